// Egress source that stages the head of a queue of finished TLP headers.
module tnb_egr_queue
  import tnb_pkg::*;
#(
    // the payload rides in the entry (at most two DWs), else it waits in a payload FIFO
    parameter bit INLINE = 1'b1
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  tlp_hdr_t                i_hdr,
    input  logic     [        63:0] i_data,            // inline payload DW0 and DW1
    input  logic     [ BEATS_W-1:0] i_beats,           // payload beats in the FIFO
    input  logic     [ BEAT_DW-1:0] i_last_dw,         // valid DWs of the last FIFO beat
    output logic                    o_pop,             // pop, the queue head enters the stage
    input  logic                    i_grant,
    input  logic                    i_flush,           // drop the staged entries
    input  logic                    i_drop_head,       // drop the head, which is not offered
    input  logic                    i_pld_valid,
    input  logic                    i_pld_free,        // no granted entry still owes FIFO beats
    output logic                    o_pld_discard,     // pop one FIFO beat of a dropped entry
    output logic                    o_advance,         // head dropped without a grant
    output logic                    o_empty,
    output logic                    o_waiting,         // a kept entry is staged, offered or not
    output logic                    o_stage_valid,
    output tlp_hdr_t                o_stage_hdr,
    output logic                    o_stage_4dw,
    output logic     [ BEATS_W-1:0] o_stage_beats,
    output logic     [ BEAT_DW-1:0] o_stage_last_dw,
    output logic     [        63:0] o_stage_data,
    // payload DWs of next cycle's head, if it is kept and if it is granted
    output logic     [LENGTH_W-1:0] o_need_dw,
    output logic     [LENGTH_W-1:0] o_need_dw_granted
);

  // STAGE ENTRY
  typedef struct packed {
    tlp_hdr_t           hdr;
    logic [63:0]        data;
    logic               long_header;
    logic [BEATS_W-1:0] beats;
    logic [BEAT_DW-1:0] last_dw;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  localparam int STAGED_W = BEATS_W + 1;  // beats of two entries
  localparam int DISCARD_W = 5;  // beats owed by dropped entries, at most the FIFO depth

  logic     ready;
  logic     unused_marked;
  logic     take;
  logic     head_valid;
  entry_t   incoming;
  entry_t   head;
  tlp_dw0_t dw0;
  logic     has_data;

  // Only Fmt and Length matter here
  logic     unused_dw0;

  assign unused_dw0 = ^dw0[28:10];
  assign dw0        = tlp_dw0_t'(i_hdr[0]);
  assign has_data   = fmt_has_data(dw0.fmt);

  // TAKE
  logic drop;

  assign take      = i_valid && ready;
  assign o_pop     = take;
  assign drop      = i_drop_head && head_valid && !i_flush;
  assign o_advance = drop;

  always_comb begin
    incoming             = '0;
    incoming.hdr         = i_hdr;
    incoming.long_header = fmt_is_4dw(dw0.fmt);
    if (INLINE) begin
      incoming.data    = i_data;
      incoming.beats   = BEATS_W'(has_data);
      incoming.last_dw = BEAT_DW'({dw0.length != LENGTH_W'(1), 1'b1});
    end else begin
      incoming.beats   = i_beats;
      incoming.last_dw = i_last_dw;
    end
  end

  tnb_egr_stage #(
      .WIDTH(ENTRY_W)
  ) u_stage (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (take),
      .i_entry          (incoming),
      .i_need_dw        (has_data ? dw0.length : '0),
      .o_ready          (ready),
      .i_grant          (i_grant || drop),
      .i_flush          (i_flush),
      .i_mark_in        (1'b0),
      .i_mark           (1'b0),
      .o_marked         (unused_marked),
      .o_valid          (head_valid),
      .o_entry          (head),
      .o_need_dw        (o_need_dw),
      .o_need_dw_granted(o_need_dw_granted)
  );

  // DROPPED PAYLOAD
  // A flushed entry whose payload is in a FIFO still owes its beats there. They are popped after
  // the beats of the TLPs already granted and before those of any later entry, which is why the
  // stage is not offered while beats are owed.
  logic [DISCARD_W-1:0] discard_r;

  if (INLINE) begin : g_inline
    assign discard_r     = '0;
    assign o_pld_discard = 1'b0;

    logic unused_pld;
    assign unused_pld = ^{i_pld_valid, i_pld_free};

`ifndef SYNTHESIS
    a_inline_never_dropped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_drop_head);
`endif
  end else begin : g_fifo
    logic [ STAGED_W-1:0] staged_r;  // FIFO beats of the staged entries
    logic [ STAGED_W-1:0] drop_beats;
    logic [ STAGED_W-1:0] staged_nxt;
    logic [ STAGED_W-1:0] staged_kept;
    logic [ STAGED_W-1:0] take_beats;
    logic [DISCARD_W-1:0] discard_nxt;

    assign o_pld_discard = (discard_r != '0) && i_pld_free && i_pld_valid;
    assign take_beats = take ? STAGED_W'(incoming.beats) : '0;
    assign drop_beats = drop ? STAGED_W'(head.beats) : '0;
    assign staged_kept = staged_r - ((i_grant || drop) ? STAGED_W'(head.beats) : '0);

    // A dropped head owes its beats like a flushed entry
    always_comb begin
      staged_nxt  = staged_kept + take_beats;
      discard_nxt = discard_r - DISCARD_W'(o_pld_discard) + DISCARD_W'(drop_beats);
      if (i_flush) begin
        staged_nxt  = '0;
        discard_nxt = discard_nxt + DISCARD_W'(staged_kept) + DISCARD_W'(take_beats);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        staged_r  <= '0;
        discard_r <= '0;
      end else begin
        staged_r  <= staged_nxt;
        discard_r <= discard_nxt;
      end
    end

`ifndef SYNTHESIS
    a_discard_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_flush || drop |-> 32'(discard_r) + 32'(staged_kept) + 32'(take_beats)
        + 32'(drop_beats) < 2 ** DISCARD_W);

    a_staged_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_valid |-> staged_r == '0);
`endif
  end

  // WAITING
  // A staged entry waits for TX even while the beats owed by a dropped one keep it from being
  // offered. A head dropped in this cycle does not wait, the entry behind it does.
  logic spare_valid;

  assign spare_valid     = !ready;
  assign o_waiting       = (head_valid && !i_drop_head) || spare_valid;

  // OUTPUTS
  assign o_stage_valid   = head_valid && (discard_r == '0) && !i_drop_head;
  assign o_empty         = !head_valid && (discard_r == '0);
  assign o_stage_hdr     = head.hdr;
  assign o_stage_4dw     = head.long_header;
  assign o_stage_beats   = head.beats;
  assign o_stage_last_dw = head.last_dw;
  assign o_stage_data    = head.data;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_valid);

  a_no_grant_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flush && i_grant));

  a_no_grant_of_dropped_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_drop_head && i_grant));

  a_offered_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stage_valid |-> o_waiting);

  a_spare_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid |-> head_valid);

  a_drop_of_staged_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_head |-> head_valid || i_flush);

  a_discard_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_discard |-> i_pld_valid);

  a_payload_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && has_data |-> dw0.length != '0 &&
      dw0.length <= (INLINE ? LENGTH_W'(2) : LENGTH_W'(MAX_PAYLOAD_DW)));

  a_beats_match_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !INLINE |-> 7'(i_beats) == (has_data ? length_beats(
      dw0.length
  ) : 7'd0));

  a_last_dw_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !INLINE && has_data |-> $countones(
      i_last_dw
  ) == ((dw0.length[3:0] == '0) ? BEAT_DW : int'(dw0.length[3:0])));
`endif

endmodule
