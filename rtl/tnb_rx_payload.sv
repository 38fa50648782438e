// Delayed payload beats of the receive pipeline, routed to ord or to the tag tracker.
module tnb_rx_payload
  import tnb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_write,           // posted write routed to the P queue in S3
    input  logic                     i_completion,      // completion header in S3
    input  tlp_hdr_t                 i_hdr,
    input  logic     [ARRIVAL_W-1:0] i_stamp,
    input  logic                     i_has_pld,         // header beat without tlast
    input  logic                     i_first,           // first payload beat leaves the delay
    input  logic                     i_body,            // a later payload beat leaves the delay
    input  logic                     i_last,
    input  logic                     i_error,           // the beat breaks the Length
    input  logic     [   DATA_W-1:0] i_data,
    output logic                     o_pld_valid,
    output logic     [   DATA_W-1:0] o_pld_data,
    output logic                     o_pld_commit,
    output logic                     o_pld_abort,
    output logic                     o_cpl_valid,
    output tlp_hdr_t                 o_cpl_hdr,
    output logic     [ARRIVAL_W-1:0] o_cpl_stamp,
    output logic                     o_cpl_beat_valid,
    output logic     [   DATA_W-1:0] o_cpl_beat_data,
    output logic                     o_cpl_beat_last,
    output logic                     o_cpl_abort
);

  // ROUTE
  // The first beat meets its header in S3, and later beats belong to the TLP held in
  // S4. The beat that breaks the Length is replaced by the abort, and the beats after
  // it are dropped.
  logic write_active_r;  // kept write between its first and last beat
  logic write_active_nxt;
  logic cpl_active_r;  // completion between its first and last beat
  logic cpl_active_nxt;
  logic write_first;
  logic write_body;
  logic cpl_first;
  logic cpl_body;
  logic beat_end;

  assign write_first = i_first && i_write && !i_error;
  assign write_body = i_body && write_active_r && !i_error;
  assign cpl_first = i_first && i_completion && !i_error;
  assign cpl_body = i_body && cpl_active_r && !i_error;
  assign beat_end = i_body && (i_last || i_error);

  always_comb begin
    write_active_nxt = write_active_r;
    if (write_first) begin
      write_active_nxt = !i_last;
    end else if (beat_end) begin
      write_active_nxt = 1'b0;
    end

    cpl_active_nxt = cpl_active_r;
    if (cpl_first) begin
      cpl_active_nxt = !i_last;
    end else if (beat_end) begin
      cpl_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_active_r <= 1'b0;
      cpl_active_r   <= 1'b0;
    end else begin
      write_active_r <= write_active_nxt;
      cpl_active_r   <= cpl_active_nxt;
    end
  end

  // PAYLOAD FIFO
  assign o_pld_valid = write_first || write_body;
  assign o_pld_data = i_data;
  assign o_pld_commit = o_pld_valid && i_last;
  assign o_pld_abort = i_body && write_active_r && i_error;

  // TAG TRACKER
  assign o_cpl_valid = i_completion;
  assign o_cpl_hdr = i_hdr;
  assign o_cpl_stamp = i_stamp;
  assign o_cpl_beat_valid = cpl_first || cpl_body;
  assign o_cpl_beat_data = i_data;
  assign o_cpl_beat_last = o_cpl_beat_valid && i_last;
  assign o_cpl_abort = i_body && cpl_active_r && i_error;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int BEAT_CNT_W = 7;

  logic [  LENGTH_W-1:0] length;
  logic [BEAT_CNT_W-1:0] cpl_beats_r;
  logic [BEAT_CNT_W-1:0] cpl_beats_expected_r;
  logic [BEAT_CNT_W-1:0] cpl_beats_seen;
  logic [BEAT_CNT_W-1:0] cpl_beats_expected;

  assign length = i_hdr[0][LENGTH_W-1:0];
  assign cpl_beats_expected = i_completion ? length_beats(length) : cpl_beats_expected_r;
  assign cpl_beats_seen = (i_completion ? '0 : cpl_beats_r) + BEAT_CNT_W'(o_cpl_beat_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_beats_r <= '0;
      cpl_beats_expected_r <= '0;
    end else begin
      cpl_beats_r <= cpl_beats_seen;
      cpl_beats_expected_r <= cpl_beats_expected;
    end
  end

  a_one_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_write && i_completion) && !(write_active_r && cpl_active_r));

  a_first_beat_with_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write || i_completion) |-> i_first == i_has_pld);

  a_completion_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_valid |-> o_cpl_beat_valid == i_has_pld);

  a_no_body_beat_with_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write || i_completion) |-> !i_body && !write_active_r && !cpl_active_r);

  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_pld_abort && o_pld_valid) && !(o_cpl_abort && (o_cpl_beat_valid || o_cpl_valid)));

  a_completion_last_matches_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_beat_last |-> cpl_beats_seen == cpl_beats_expected);

  a_completion_beats_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_beat_valid |-> cpl_beats_seen <= cpl_beats_expected);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_pld_valid, o_pld_abort, o_cpl_valid, o_cpl_beat_valid, o_cpl_abort}
  ));
`endif

endmodule
