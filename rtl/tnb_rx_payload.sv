// Delayed payload beats of the receive pipeline, routed to ord or to the tag tracker.
module tnb_rx_payload
  import tnb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,           // function reset, the pipeline is discarded
    input  logic                     i_write,           // posted write routed to the P queue in S3
    input  logic                     i_drop,            // the write in S4 is dropped at its end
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
  // it are dropped. The last beat of a write that is dropped in S4 is replaced by the
  // abort too.
  logic write_active_r;  // kept write between its first and last beat
  logic write_active_nxt;
  logic held_r;  // one-beat write, its beat waits for the header in S4
  logic [DATA_W-1:0] held_data_r;
  logic write_single;
  logic held_write;
  logic cpl_active_r;  // completion between its first and last beat
  logic cpl_active_nxt;
  logic write_first;
  logic write_body;
  logic cpl_first;
  logic cpl_body;
  logic beat_end;

  assign write_first = i_first && i_write && !i_error;
  assign write_body = i_body && write_active_r && !i_error && !(i_last && i_drop) && !i_flush;
  assign cpl_first = i_first && i_completion && !i_error;
  assign cpl_body = i_body && cpl_active_r && !i_error && !i_flush;
  assign beat_end = i_body && (i_last || i_error);

  // A write of one beat would be committed in S3, a cycle before its header leaves S4.
  // Its beat is held for that cycle, so that containment or a function reset in between
  // can still drop the write whole.
  assign write_single = write_first && i_last;
  assign held_write = held_r && !i_drop && !i_flush;

  always_comb begin
    write_active_nxt = write_active_r;
    if (i_flush) begin
      write_active_nxt = 1'b0;
    end else if (write_first) begin
      write_active_nxt = !i_last;
    end else if (beat_end) begin
      write_active_nxt = 1'b0;
    end

    cpl_active_nxt = cpl_active_r;
    if (i_flush) begin
      cpl_active_nxt = 1'b0;
    end else if (cpl_first) begin
      cpl_active_nxt = !i_last;
    end else if (beat_end) begin
      cpl_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_active_r <= 1'b0;
      cpl_active_r   <= 1'b0;
      held_r         <= 1'b0;
    end else begin
      write_active_r <= write_active_nxt;
      cpl_active_r   <= cpl_active_nxt;
      held_r         <= write_single && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_single) begin
      held_data_r <= i_data;
    end
  end

  // PAYLOAD FIFO
  // A function reset rolls back the beats of the write it interrupts.
  assign o_pld_valid = (write_first && !i_last) || write_body || held_write;
  assign o_pld_data = held_r ? held_data_r : i_data;
  assign o_pld_commit = o_pld_valid && (held_r || i_last);
  assign o_pld_abort = write_active_r && (i_flush || (i_body && (i_error || (i_last && i_drop))));

  // TAG TRACKER
  // A completion whose header went to the tag tracker and whose beats a function reset
  // cut off is ended like a Length mismatch.
  assign o_cpl_valid = i_completion;
  assign o_cpl_hdr = i_hdr;
  assign o_cpl_stamp = i_stamp;
  assign o_cpl_beat_valid = cpl_first || cpl_body;
  assign o_cpl_beat_data = i_data;
  assign o_cpl_beat_last = o_cpl_beat_valid && i_last;
  assign o_cpl_abort = cpl_active_r && (i_flush || (i_body && i_error));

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

  // The beat after a one-beat write's only beat belongs to no TLP yet, so the held beat
  // never meets another
  a_held_beat_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r |-> !i_first && !i_body && !write_active_r && !i_write);

  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |-> !i_write && !i_completion && !o_pld_valid && !o_cpl_beat_valid);

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |=> !write_active_r && !cpl_active_r && !held_r);

  // Every completion header with payload is ended by its last beat or by an abort
  logic cpl_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_open_r <= 1'b0;
    end else begin
      cpl_open_r <= (cpl_open_r || (o_cpl_valid && i_has_pld)) && !o_cpl_beat_last && !o_cpl_abort;
    end
  end

  a_completion_ended_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> !cpl_open_r);

  a_completion_ended_by_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !cpl_open_r);

  a_commit_ends_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pld_commit |-> !o_pld_abort && (held_r || write_active_r || write_first));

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
