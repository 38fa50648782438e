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

  logic     ready;
  logic     take;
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
  assign take       = i_valid && ready;
  assign o_pop      = take;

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
      .i_grant          (i_grant),
      .i_flush          (1'b0),
      .o_valid          (o_stage_valid),
      .o_entry          (head),
      .o_need_dw        (o_need_dw),
      .o_need_dw_granted(o_need_dw_granted)
  );

  // OUTPUTS
  assign o_stage_hdr     = head.hdr;
  assign o_stage_4dw     = head.long_header;
  assign o_stage_beats   = head.beats;
  assign o_stage_last_dw = head.last_dw;
  assign o_stage_data    = head.data;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_valid);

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
