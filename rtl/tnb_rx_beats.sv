// Input beats of the receive pipeline, their Length check and the discard after a function reset.
module tnb_rx_beats
  import tnb_pkg::*;
#(
    parameter int BEAT_CNT_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,  // function reset, every TLP in the pipeline is discarded
    input logic i_link_reset,
    input logic [HDR_W-1:0] i_tdata,  // header bits of the beat
    input logic i_tlast,
    input logic i_tvalid,
    input logic i_tready,
    input logic i_s0_valid,
    input logic i_s0_last,
    input logic [BEAT_CNT_W-1:0] i_s0_beats,
    input logic i_s0_checked,
    output logic o_take_header,
    output logic o_take_first,
    output logic o_take_body,
    output logic o_beat_error,
    output tlp_hdr_t o_header,
    output logic [BEAT_CNT_W-1:0] o_header_beats,  // payload beats the Length asks for
    output logic o_header_checked,  // Length can be checked against the beats
    output logic o_body,
    output logic o_skip
);

  // BEAT STATE
  logic body_r;  // inside a payload, past its first beat
  logic body_nxt;
  logic [BEAT_CNT_W-1:0] beats_left_r;
  logic [BEAT_CNT_W-1:0] beats_left_nxt;
  logic length_checked_r;
  logic length_checked_nxt;
  logic skip_r;  // rest of a TLP cut by a function reset, discarded through tlast
  logic skip_nxt;

  // INPUT BEATS
  logic beat_take;
  logic take_skip;
  logic take_header;
  logic take_first;
  logic take_body;
  logic [BEAT_CNT_W-1:0] beats_expected;
  logic beat_checked;
  logic beat_error;
  tlp_hdr_t header_in;
  tlp_dw0_t header_in_dw0;

  assign beat_take = i_tvalid && i_tready;
  assign take_skip = beat_take && skip_r;
  assign take_first = beat_take && i_s0_valid && !i_s0_last;
  assign take_body = beat_take && body_r;
  assign take_header = beat_take && !skip_r && !body_r && !(i_s0_valid && !i_s0_last);

  assign header_in_dw0 = i_tdata[31:0];

  // DW3 of a 3 DW header is not part of the TLP and is cleared for the error log
  always_comb begin
    header_in = i_tdata[HDR_W-1:0];
    if (!header_in_dw0.fmt[2] && !fmt_is_4dw(header_in_dw0.fmt)) begin
      header_in[3] = '0;
    end
  end

  // A beat breaks the Length when tlast comes early, or when the expected last beat
  // has no tlast. Every beat after that breaks it too, and the payload paths act on
  // the first one only.
  always_comb begin
    beats_expected = take_first ? i_s0_beats : beats_left_r;
    beat_checked = take_first ? i_s0_checked : length_checked_r;
    beat_error = beat_checked &&
        (i_tlast ? (beats_expected != BEAT_CNT_W'(1)) : (beats_expected <= BEAT_CNT_W'(1)));
  end

  // A function reset discards the TLPs in the pipeline. On a link reset the controller
  // drops the TLP it was sending, and otherwise it still sends the rest of it once ready
  // rises, so those beats are skipped before the next header.
  always_comb begin
    body_nxt = body_r;
    beats_left_nxt = beats_left_r;
    length_checked_nxt = length_checked_r;
    skip_nxt = skip_r;
    if (i_flush) begin
      body_nxt = 1'b0;
      beats_left_nxt = '0;
      length_checked_nxt = 1'b0;
      skip_nxt = !i_link_reset && (skip_r || body_r || (i_s0_valid && !i_s0_last));
    end else if (take_skip) begin
      skip_nxt = !i_tlast;
    end else if (take_first || take_body) begin
      body_nxt = !i_tlast;
      beats_left_nxt = (beats_expected == '0) ? '0 : beats_expected - 1'b1;
      length_checked_nxt = beat_checked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      body_r <= 1'b0;
      beats_left_r <= '0;
      length_checked_r <= 1'b0;
      skip_r <= 1'b0;
    end else begin
      body_r <= body_nxt;
      beats_left_r <= beats_left_nxt;
      length_checked_r <= length_checked_nxt;
      skip_r <= skip_nxt;
    end
  end

  // OUTPUTS
  assign o_take_header = take_header;
  assign o_take_first = take_first;
  assign o_take_body = take_body;
  assign o_beat_error = beat_error;
  assign o_header = header_in;
  assign o_header_beats = fmt_has_data(header_in_dw0.fmt) ? length_beats(header_in_dw0.length) : '0;
  assign o_header_checked = !header_in_dw0.fmt[2];
  assign o_body = body_r;
  assign o_skip = skip_r;

  // UNUSED BITS
  logic unused_bits;

  assign unused_bits = ^header_in_dw0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_body_leaves_s0_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_r |-> !i_s0_valid);

  a_link_reset_clears_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset |=> !skip_r);

  a_skip_only_after_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      skip_r
  ) |-> $past(
      i_flush
  ) && !$past(
      i_link_reset
  ));

  a_skip_takes_no_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_r |-> !take_header && !take_first && !take_body && !i_s0_valid);

  a_skip_ends_at_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_skip && i_tlast && !i_flush |=> !skip_r);

  // Length check against a plain count of the payload beats taken since the header, so
  // that no beat state left from a TLP cut by a function reset can break the next TLP
  localparam int COUNT_W = 8;

  logic [COUNT_W-1:0] count_taken_r;  // payload beats of the TLP being received
  logic [COUNT_W-1:0] count_wanted_r;  // payload beats its Length asks for
  logic count_checked_r;
  logic [COUNT_W-1:0] count_beat;  // number of the beat taken in this cycle
  logic count_error;

  assign count_beat = (count_taken_r == '1) ? count_taken_r : count_taken_r + 1'b1;
  assign count_error = count_checked_r &&
      (i_tlast ? (count_beat != count_wanted_r) : (count_beat >= count_wanted_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_taken_r   <= '0;
      count_wanted_r  <= '0;
      count_checked_r <= 1'b0;
    end else if (take_header) begin
      count_taken_r <= '0;
      count_wanted_r <= fmt_has_data(
          header_in_dw0.fmt
      ) ? COUNT_W'(length_beats(
          header_in_dw0.length
      )) : '0;
      count_checked_r <= !header_in_dw0.fmt[2];
    end else if (take_first || take_body) begin
      count_taken_r <= count_beat;
    end
  end

  a_payload_beat_length_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_first || take_body) |-> beat_error == count_error);

  a_header_beat_length_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_header && i_tlast |=>
      i_s0_checked == count_checked_r && (i_s0_beats != '0) == (count_wanted_r != '0));
`endif

endmodule
