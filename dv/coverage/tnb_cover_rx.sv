// Cover points of one RX stream, taken from the ports.
module tnb_cover_rx
  import tnb_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_link_up,
    input  logic [DATA_W-1:0] i_tdata,
    input  logic              i_tlast,
    input  logic              i_tvalid,
    input  logic              i_tready,
    input  logic              i_np_grant,
    input  logic              i_release_tlp,  // a TLP was presented on an RX at reset release
    output logic              o_inside        // a TLP has started and not ended
);

  localparam int BEAT_COUNT_W = 8;
  localparam int GRANT_WAIT_MAX = 2;  // cycles from the first grant to the read

  // HEADER FIELDS
  tlp_dw0_t header;
  logic     beat;
  logic     posted;
  logic     non_posted;

  assign header = tlp_dw0_t'(i_tdata[31:0]);
  assign beat = i_tvalid && i_tready;
  assign posted = (header.kind == TYPE_MEM) && fmt_has_data(header.fmt);
  assign non_posted = (header.fmt != FMT_PREFIX) && !posted &&
      (header.kind[4:3] != TYPE_MSG_HI) && !(header.kind inside {TYPE_CPL, TYPE_CPL_LOCK});

  // TLP TRACKER
  // The tracker starts again at reset and while the link is down, because the controller may
  // cut a TLP there.
  logic                    inside_r;
  logic                    posted_r;
  logic                    non_posted_r;
  logic [BEAT_COUNT_W-1:0] beats_r;
  logic [BEAT_COUNT_W-1:0] expected_r;
  logic [BEAT_COUNT_W-1:0] expected;

  assign expected = fmt_has_data(
      header.fmt
  ) ? BEAT_COUNT_W'(length_beats(
      header.length
  )) + 1'b1 : BEAT_COUNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      inside_r <= 1'b0;
    end else if (beat) begin
      inside_r <= !i_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && !inside_r) begin
      posted_r     <= posted;
      non_posted_r <= non_posted;
      expected_r   <= expected;
      beats_r      <= BEAT_COUNT_W'(1);
    end else if (beat) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  assign o_inside = inside_r;

  logic early;
  logic late;

  assign early = beat && (inside_r ? (i_tlast && (beats_r + 1'b1 < expected_r)) :
                                     (i_tlast && (expected > BEAT_COUNT_W'(1))));
  assign late = beat && (inside_r ? (!i_tlast && (beats_r + 1'b1 >= expected_r)) :
                                    (!i_tlast && (expected == BEAT_COUNT_W'(1))));

  // FIRST GRANT AFTER RESET
  logic                    rst_n_r;
  logic                    granted_r;
  logic                    np_taken_r;
  logic [BEAT_COUNT_W-1:0] grant_age_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      granted_r   <= 1'b0;
      np_taken_r  <= 1'b0;
      grant_age_r <= '0;
    end else begin
      if (i_np_grant) begin
        granted_r <= 1'b1;
      end
      if (granted_r && (grant_age_r != '1)) begin
        grant_age_r <= grant_age_r + 1'b1;
      end
      if (beat && !inside_r && non_posted) begin
        np_taken_r <= 1'b1;
      end
    end
  end

  // Nothing is counted before the first reset, because the trackers start from random state
  logic seen_reset_r;

  initial seen_reset_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_reset_r <= 1'b1;
    end
  end

  // COVER POINTS
  logic rx_up;

  assign rx_up = seen_reset_r && i_rst_n && i_link_up;

  c_length_early_posted :
  cover property (@(posedge i_clk) rx_up && early && (inside_r ? posted_r : posted));
  c_length_late_posted :
  cover property (@(posedge i_clk) rx_up && late && (inside_r ? posted_r : posted));
  c_length_early_non_posted :
  cover property (@(posedge i_clk) rx_up && early && (inside_r ? non_posted_r : non_posted));
  c_length_late_non_posted :
  cover property (@(posedge i_clk) rx_up && late && (inside_r ? non_posted_r : non_posted));

  c_rx_tlp_at_reset_release :
  cover property (@(posedge i_clk) seen_reset_r && !rst_n_r && i_rst_n && i_tvalid);
  c_read_at_first_grant :
  cover property (@(posedge i_clk) rx_up && i_release_tlp && granted_r && !np_taken_r &&
      (grant_age_r <= BEAT_COUNT_W'(GRANT_WAIT_MAX)) && i_tvalid && !inside_r && non_posted);

endmodule
