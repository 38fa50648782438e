// Non-posted grant of one RX stream, reserving an NP queue entry and a local completion entry.
module tnb_rx_grant
  import tnb_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_classified,   // a non-posted TLP leaves S4
    input  logic i_forwarded,    // with i_classified, it was pushed into the NP queue
    input  logic i_malformed,    // with i_classified, it was dropped without a completion
    input  logic i_np_release,   // ord popped an NP entry
    input  logic i_loc_release,  // the egress popped a local completion
    output logic o_np_grant
);

  localparam int NP_FREE_W = $clog2(NP_DEPTH + 1);

  // FREE ENTRIES
  logic [NP_FREE_W-1:0] np_free_r;
  logic [NP_FREE_W-1:0] np_free_nxt;
  logic [  GRANT_W-1:0] loc_free_r;
  logic [  GRANT_W-1:0] loc_free_nxt;
  logic                 grant_r;
  logic                 give;
  logic                 np_return;
  logic                 loc_return;

  // A classified TLP gives back the entry it turned out not to need, and both if it
  // was malformed
  assign np_return = i_classified && !i_forwarded;
  assign loc_return = i_classified && (i_forwarded || i_malformed);

  assign give = (np_free_r != '0) && (loc_free_r != '0);

  assign np_free_nxt = np_free_r - NP_FREE_W'(give) + NP_FREE_W'(i_np_release) +
      NP_FREE_W'(np_return);
  assign loc_free_nxt = loc_free_r - GRANT_W'(give) + GRANT_W'(i_loc_release) +
      GRANT_W'(loc_return);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_free_r  <= NP_FREE_W'(NP_DEPTH);
      loc_free_r <= GRANT_W'(LOCAL_CPL_DEPTH);
      grant_r    <= 1'b0;
    end else begin
      np_free_r  <= np_free_nxt;
      loc_free_r <= loc_free_nxt;
      grant_r    <= give;
    end
  end

  assign o_np_grant = grant_r && i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_np_grant);

  a_np_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_free_r <= NP_FREE_W'(NP_DEPTH));

  a_loc_free_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_free_r <= GRANT_W'(LOCAL_CPL_DEPTH));

  a_forwarded_is_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_classified |-> !(i_forwarded && i_malformed));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_classified, i_np_release, i_loc_release, o_np_grant}
  ));
`endif

endmodule
