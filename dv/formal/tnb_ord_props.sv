// Ordering of pieces and completions behind earlier posted writes in tnb_ord, bound into the unit.
module tnb_ord_props
  import tnb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_event,
    input logic                 i_src_fail,
    input logic                 i_dst_fail,
    input logic                 i_p_hdr_valid,
    input logic                 i_p_drop,
    input logic [          5:0] i_p_hdr_free,
    input logic                 i_p_valid,
    input logic                 i_p_pop,
    input logic                 i_p_retire,
    input logic                 i_np_valid,
    input logic [ARRIVAL_W-1:0] i_np_stamp,
    input logic                 i_np_shown,      // head offered to the egress
    input logic                 i_np_pop,
    input logic                 i_np_pop_any,    // egress, tag tracker or drop pop
    input logic                 i_np_head_issued,
    input logic                 i_ans_valid,
    input logic                 i_ans_pop,
    input logic                 i_cpld_valid,
    input logic [ARRIVAL_W-1:0] i_cpld_stamp,
    input logic                 i_cpld_bypass,
    input logic                 i_cpld_shown,
    input logic                 i_cpld_pop
);

  localparam int HALF = 2 ** (ARRIVAL_W - 1);
  localparam int HELD_W = 8;

  // TRACK CHOICE
  // The prover picks the tracked write and entries. Simulation tracks the next one whenever free.
  logic pick_write;
  logic pick_np;
  logic pick_cpl;

`ifdef FORMAL
  (* anyseq *) logic pick_write_any;
  (* anyseq *) logic pick_np_any;
  (* anyseq *) logic pick_cpl_any;
  assign pick_write = pick_write_any;
  assign pick_np    = pick_np_any;
  assign pick_cpl   = pick_cpl_any;
`else
  assign pick_write = 1'b1;
  assign pick_np    = 1'b1;
  assign pick_cpl   = 1'b1;
`endif

  // NUMBERING
  // Writes are numbered from zero in the order of their pushes and drops. The egress retires
  // pushed writes in push order, after it has popped them.
  logic [ARRIVAL_W-1:0] number_r;
  logic [   HELD_W-1:0] pushed_r;  // pushed and not retired
  logic [   HELD_W-1:0] popped_r;  // popped and not retired
  logic                 numbered;

  assign numbered = i_p_hdr_valid || i_p_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      number_r <= '0;
      pushed_r <= '0;
      popped_r <= '0;
    end else begin
      number_r <= number_r + ARRIVAL_W'(numbered);
      pushed_r <= pushed_r + HELD_W'(i_p_hdr_valid) - HELD_W'(i_p_retire);
      popped_r <= popped_r + HELD_W'(i_p_pop) - HELD_W'(i_p_retire);
    end
  end

  // TRACKED WRITE
  logic                 write_tracked_r;
  logic                 write_pending_r;  // numbered and not retired
  logic [ARRIVAL_W-1:0] write_number_r;
  logic [   HELD_W-1:0] write_ahead_r;  // pushed writes retired before it
  logic                 write_start;

  assign write_start = numbered && pick_write && !write_tracked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_tracked_r <= 1'b0;
      write_pending_r <= 1'b0;
      write_ahead_r   <= '0;
    end else if (write_start) begin
      write_tracked_r <= 1'b1;
      write_pending_r <= i_p_hdr_valid;
      write_ahead_r   <= pushed_r - HELD_W'(i_p_retire);
    end else if (write_pending_r && i_p_retire) begin
      if (write_ahead_r == '0) begin
        write_pending_r <= 1'b0;
      end else begin
        write_ahead_r <= write_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_start) begin
      write_number_r <= number_r;
    end
  end

  // A stamp is the number of the first write its entry must not pass
  function automatic logic write_before(input logic [ARRIVAL_W-1:0] stamp);
    logic [ARRIVAL_W-1:0] distance;
    distance = stamp - write_number_r;
    return write_pending_r && (distance != '0) && (distance < ARRIVAL_W'(HALF));
  endfunction

  // TRACKED NON-POSTED ENTRY
  logic [   HELD_W-1:0] np_held_r;
  logic                 np_tracked_r;
  logic [   HELD_W-1:0] np_ahead_r;
  logic [ARRIVAL_W-1:0] np_stamp_r;
  logic                 np_start;
  logic                 np_at_head;

  assign np_start   = i_np_valid && pick_np && !np_tracked_r;
  assign np_at_head = np_tracked_r && (np_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_held_r    <= '0;
      np_tracked_r <= 1'b0;
      np_ahead_r   <= '0;
    end else begin
      np_held_r <= np_held_r + HELD_W'(i_np_valid) - HELD_W'(i_np_pop_any);
      if (np_start) begin
        np_tracked_r <= 1'b1;
        np_ahead_r   <= np_held_r - HELD_W'(i_np_pop_any);
      end else if (np_tracked_r && i_np_pop_any) begin
        if (np_at_head) begin
          np_tracked_r <= 1'b0;
        end else begin
          np_ahead_r <= np_ahead_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (np_start) begin
      np_stamp_r <= i_np_stamp;
    end
  end

  // TRACKED COMPLETION ENTRY
  // A completion with the bypass bit, or one waiting at an event, is not held behind writes
  logic [   HELD_W-1:0] cpl_held_r;
  logic                 cpl_tracked_r;
  logic                 cpl_ordered_r;
  logic [   HELD_W-1:0] cpl_ahead_r;
  logic [ARRIVAL_W-1:0] cpl_stamp_r;
  logic                 cpl_start;
  logic                 cpl_at_head;

  assign cpl_start   = i_cpld_valid && pick_cpl && !cpl_tracked_r;
  assign cpl_at_head = cpl_tracked_r && (cpl_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_held_r    <= '0;
      cpl_tracked_r <= 1'b0;
      cpl_ordered_r <= 1'b0;
      cpl_ahead_r   <= '0;
    end else begin
      cpl_held_r <= cpl_held_r + HELD_W'(i_cpld_valid) - HELD_W'(i_cpld_pop);
      if (cpl_start) begin
        cpl_tracked_r <= 1'b1;
        cpl_ordered_r <= !i_cpld_bypass && !i_event;
        cpl_ahead_r   <= cpl_held_r - HELD_W'(i_cpld_pop);
      end else if (cpl_tracked_r) begin
        if (i_event) begin
          cpl_ordered_r <= 1'b0;
        end
        if (i_cpld_pop) begin
          if (cpl_at_head) begin
            cpl_tracked_r <= 1'b0;
          end else begin
            cpl_ahead_r <= cpl_ahead_r - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_start) begin
      cpl_stamp_r <= i_cpld_stamp;
    end
  end

  // RULES
  logic np_ordered;
  logic cpl_ordered;

  assign np_ordered  = !(np_at_head && i_np_shown && write_before(np_stamp_r));
  assign cpl_ordered = !(cpl_at_head && cpl_ordered_r && i_cpld_shown && write_before(cpl_stamp_r));

  // INPUT RULES
  // rx pushes a write only with header room and the egress pops only shown heads and retires
  // writes it has popped. The stamp windows are proof constraints only: rx stamps a read with
  // the count of writes that passed S3 (at most one not yet numbered) and a completion part
  // with the count when it passed S3.
  logic                 writer_legal;
  logic                 reader_legal;

  assign writer_legal = !(i_p_hdr_valid && i_p_drop) && (!i_p_hdr_valid || (i_p_hdr_free != '0))
      && (!i_event || i_src_fail || i_dst_fail);
  assign reader_legal = (!i_p_pop || i_p_valid) && (!i_p_retire || (popped_r != '0))
      && (!i_np_pop || i_np_shown) && (!i_ans_pop || i_ans_valid)
      && (!i_cpld_pop || i_cpld_shown) && (!i_np_head_issued || i_np_shown);

`ifdef FORMAL
  localparam int CPL_STAMP_LAG = 4;  // numbers a completion stamp may trail the numbering

  logic [ARRIVAL_W-1:0] np_stamp_lead;
  logic [ARRIVAL_W-1:0] cpl_stamp_lag;
  logic                 stamps_legal;

  assign np_stamp_lead = i_np_stamp - number_r;
  assign cpl_stamp_lag = number_r - i_cpld_stamp;
  assign stamps_legal = (!i_np_valid || ((np_stamp_lead <= ARRIVAL_W'(1))
      && (np_held_r < HELD_W'(NP_DEPTH)))) && (!i_cpld_valid
      || (((cpl_stamp_lag <= ARRIVAL_W'(CPL_STAMP_LAG)) || (cpl_stamp_lag == '1))
      && (cpl_held_r < HELD_W'(CPL_DEPTH))));

  // Proofs start in reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_writer_legal : assume (writer_legal);
      u_reader_legal : assume (reader_legal);
      u_stamps_legal : assume (stamps_legal);
      p_np_ordered : assert (np_ordered);
      p_cpl_ordered : assert (cpl_ordered);
      c_np_waited : cover (np_at_head && !i_np_shown && write_before(np_stamp_r));
      c_cpl_waited : cover (cpl_at_head && cpl_ordered_r && !i_cpld_shown
          && write_before(cpl_stamp_r));
    end
  end
`else
  a_writer_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_legal);

  a_reader_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reader_legal);

  a_np_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_ordered);

  a_cpl_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_ordered);
`endif

endmodule

bind tnb_ord tnb_ord_props u_ord_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_event         (i_event),
    .i_src_fail      (i_src_fail),
    .i_dst_fail      (i_dst_fail),
    .i_p_hdr_valid   (i_p_hdr_valid),
    .i_p_drop        (i_p_drop),
    .i_p_hdr_free    (o_p_hdr_free),
    .i_p_valid       (o_p_valid),
    .i_p_pop         (i_p_pop),
    .i_p_retire      (i_p_retire),
    .i_np_valid      (i_np_valid),
    .i_np_stamp      (i_np_desc.stamp),
    .i_np_shown      (o_np_valid),
    .i_np_pop        (i_np_pop),
    .i_np_pop_any    (np_pop_any),
    .i_np_head_issued(i_np_head_issued),
    .i_ans_valid     (o_ans_valid),
    .i_ans_pop       (i_ans_pop),
    .i_cpld_valid    (i_cpld_valid),
    .i_cpld_stamp    (i_cpld_desc.stamp),
    .i_cpld_bypass   (i_cpld_desc.bypass),
    .i_cpld_shown    (o_cpld_valid),
    .i_cpld_pop      (i_cpld_pop)
);
