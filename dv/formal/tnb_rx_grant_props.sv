// Unused non-posted grants of a controller model against the grant of tnb_rx, bound into tnb_rx.
module tnb_rx_grant_props
  import tnb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_reset,
    input logic i_link_reset,
    input logic i_init_flr,
    input logic i_fail,
    input logic i_fail_stall,
    input logic [31:0] i_tdata,  // header DW0 of the beat
    input logic i_tlast,
    input logic i_tvalid,
    input logic i_tready,
    input logic i_np_grant,
    input logic i_np_valid,  // NP queue entry used
    input logic i_np_release,
    input logic i_loc_valid,
    input logic i_loc_non_posted,  // local entry used until its completion leaves
    input logic i_loc_release,
    input logic i_held_busy,  // requests held through an Initiate FLR not yet replayed
    input logic [GRANT_W-1:0] i_unclassified,  // grants issued and not classified or taken back
    input logic [GRANT_W-1:0] i_spent,  // grants of the TLPs inside rx
    input logic i_pulse  // grant pulse leaving in this cycle
);

  localparam int COUNT_W = 7;

  // The defined non-posted types, written from the Fmt and Type table of the base specification
  function automatic logic needs_grant(input logic [31:0] dw0);
    tlp_dw0_t fields;
    logic [2:0] fmt;
    logic [4:0] kind;
    fields = dw0;
    fmt = fields.fmt;
    kind = fields.kind;
    case (kind)
      TYPE_MEM, TYPE_MEM_LOCK: return fmt inside {FMT_3DW, FMT_4DW};
      TYPE_IO, TYPE_CFG0, TYPE_CFG1: return fmt inside {FMT_3DW, FMT_3DW_DATA};
      TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: return fmt inside {FMT_3DW_DATA, FMT_4DW_DATA};
      default: return 1'b0;
    endcase
  endfunction

  // CONTROLLER MODEL
  // The controller counts the pulses it has not used and sends a non-posted TLP only on one. It
  // forgets them when a function reset of its side begins, except one that only an egress stall
  // started, and when its link resets or another event comes during that reset.
  logic               beat;
  logic               header;
  logic               in_tlp_r;
  logic               keep;
  logic               keep_r;
  logic [COUNT_W-1:0] unused_r;
  logic [COUNT_W-1:0] np_used_r;  // NP queue entries held by forwarded reads
  logic [COUNT_W-1:0] loc_used_r;  // local entries held by requests answered locally

  assign beat   = i_tvalid && i_tready;
  assign header = beat && !in_tlp_r && needs_grant(i_tdata);
  assign keep   = i_func_reset && !i_link_reset && (i_fail_stall || (keep_r && !i_fail));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      in_tlp_r <= 1'b0;
    end else if (beat) begin
      in_tlp_r <= !i_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r     <= 1'b0;
      unused_r   <= '0;
      np_used_r  <= '0;
      loc_used_r <= '0;
    end else begin
      keep_r <= keep;
      if (i_func_reset && !keep) begin
        unused_r <= '0;
      end else begin
        unused_r <= unused_r + COUNT_W'(i_np_grant) - COUNT_W'(header);
      end
      np_used_r <= np_used_r + COUNT_W'(i_np_valid) - COUNT_W'(i_np_release);
      loc_used_r <= loc_used_r + COUNT_W'(i_loc_valid && i_loc_non_posted) - COUNT_W'(i_loc_release);
    end
  end

  // RULES
  // Every grant issued is unused at the controller, on its way, or used by a TLP inside rx, so
  // no grant is lost and none is counted that the controller does not have
  logic unused_bound;
  logic unused_counted;

  assign unused_bound   = unused_r <= COUNT_W'(LOCAL_CPL_DEPTH);
  assign unused_counted = 32'(unused_r) + 32'(i_spent) + 32'(i_pulse) == 32'(i_unclassified);

`ifdef FORMAL
  logic first_cycle_r = 1'b1;
  logic flr_reset_r;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
    flr_reset_r   <= i_rst_n && i_init_flr;
  end

  // The resets and events come as tnb_cont makes them, the Initiate FLR as in the outcome proof,
  // and ord and cfg return only entries that are held
  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_link_in_func : assume (!i_link_reset || i_func_reset);
      u_fail_in_func : assume (!i_fail || i_func_reset);
      u_stall_is_fail : assume (!i_fail_stall || i_fail);
      u_init_flr_legal :
      assume (!(i_init_flr && (i_func_reset || flr_reset_r || i_held_busy)) &&
              (!flr_reset_r || i_func_reset));
      u_grant_used : assume (!header || (unused_r != '0));
      u_np_release_held : assume (!i_np_release || (np_used_r != '0));
      u_loc_release_held : assume (!i_loc_release || (loc_used_r != '0));
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_unused_bound : assert (unused_bound);
      p_unused_counted : assert (unused_counted);
    end
  end
`else
  a_rx_unused_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unused_bound);

  a_rx_unused_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unused_counted);
`endif

endmodule

bind tnb_rx tnb_rx_grant_props u_rx_grant_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_func_reset    (i_func_reset),
    .i_link_reset    (i_link_reset),
    .i_init_flr      (i_init_flr),
    .i_fail          (i_fail),
    .i_fail_stall    (i_fail_stall),
    .i_tdata         (i_rx_tdata[31:0]),
    .i_tlast         (i_rx_tlast),
    .i_tvalid        (i_rx_tvalid),
    .i_tready        (o_rx_tready),
    .i_np_grant      (o_np_grant),
    .i_np_valid      (o_np_valid),
    .i_np_release    (i_np_release),
    .i_loc_valid     (o_loc_valid),
    .i_loc_non_posted(o_loc_req.non_posted),
    .i_loc_release   (i_loc_release),
    .i_held_busy     (held_valid_r != '0),
    .i_unclassified  (u_output.u_grant.unclassified_r),
    .i_spent         (u_output.u_grant.spent),
    .i_pulse         (u_output.u_grant.grant_r)
);
