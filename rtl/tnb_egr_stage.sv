// Two-entry stage of one egress source, a head offered to the arbiter and a spare behind it.
module tnb_egr_stage
  import tnb_pkg::*;
#(
    parameter int WIDTH = 8
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_push,
    input  logic [   WIDTH-1:0] i_entry,
    input  logic [LENGTH_W-1:0] i_need_dw,         // payload DWs of the pushed entry
    output logic                o_ready,           // room for a push this cycle
    input  logic                i_grant,
    input  logic                i_flush,           // drop every entry but a granted head
    input  logic                i_mark_in,         // mark of the pushed entry
    input  logic                i_mark,            // mark every entry held or pushed this cycle
    output logic                o_marked,          // mark of the head
    output logic                o_valid,
    output logic [   WIDTH-1:0] o_entry,
    // payload DWs of next cycle's head, if it is kept and if it is granted
    output logic [LENGTH_W-1:0] o_need_dw,
    output logic [LENGTH_W-1:0] o_need_dw_granted
);

  typedef struct packed {
    logic                mark;
    logic [LENGTH_W-1:0] need_dw;
    logic [WIDTH-1:0]    bits;
  } slot_t;

  // REGISTERS
  logic  head_valid_r;
  logic  head_valid_nxt;
  slot_t head_r;
  slot_t head_nxt;
  logic  spare_valid_r;
  logic  spare_valid_nxt;
  slot_t spare_r;
  slot_t spare_nxt;

  logic  push;
  slot_t incoming;

  // The room depends only on registered state, so a source never waits for this cycle's grant
  assign o_ready = !spare_valid_r;
  assign push = i_push && !i_flush;
  assign incoming = '{mark: i_mark_in, need_dw: i_need_dw, bits: i_entry};

  always_comb begin
    head_valid_nxt  = head_valid_r;
    head_nxt        = head_r;
    spare_valid_nxt = spare_valid_r;
    spare_nxt       = spare_r;

    if (!head_valid_r || i_grant) begin
      head_valid_nxt = spare_valid_r || push;
      head_nxt       = spare_valid_r ? spare_r : incoming;
      if (spare_valid_r) begin
        spare_valid_nxt = 1'b0;
      end
    end else if (push) begin
      spare_valid_nxt = 1'b1;
      spare_nxt       = incoming;
    end

    if (i_mark) begin
      head_nxt.mark  = 1'b1;
      spare_nxt.mark = 1'b1;
    end

    if (i_flush) begin
      head_valid_nxt  = 1'b0;
      spare_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      head_valid_r  <= head_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    spare_r <= spare_nxt;
  end

  // OUTPUTS
  assign o_valid           = head_valid_r;
  assign o_entry           = head_r.bits;
  assign o_marked          = head_r.mark;
  assign o_need_dw         = head_valid_r ? head_r.need_dw : incoming.need_dw;
  assign o_need_dw_granted = spare_valid_r ? spare_r.need_dw : incoming.need_dw;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready);

  a_grant_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> head_valid_r);

  a_spare_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> head_valid_r);

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r && !i_grant && !i_flush |=> head_valid_r && $stable(
      head_r.bits
  ));

  a_spare_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spare_valid_r && !i_grant && !i_flush |=> spare_valid_r && $stable(
      spare_r.bits
  ));

  a_spare_moves_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spare_valid_r && i_grant && !i_flush |=> head_valid_r && !spare_valid_r &&
      head_r.bits == $past(
      spare_r.bits
  ));

  a_push_enters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |=> (spare_valid_r ? spare_r.bits : head_r.bits) == $past(
      incoming.bits
  ));

  // A mark is never lost while its entry is held
  a_mark_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r && head_r.mark && !i_grant && !i_flush |=> head_r.mark);

  a_mark_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mark |=> (!head_valid_r || head_r.mark) && (!spare_valid_r || spare_r.mark));

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |=> !head_valid_r && !spare_valid_r);
`endif

endmodule
