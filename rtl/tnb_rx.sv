// Receive pipeline of one side, from the RX stream to xlat, ord, cfg and the tag tracker.
module tnb_rx
  import tnb_pkg::*;
#(
    parameter logic SIDE = SIDE_A,
    parameter int SEG_SHIFT_W0 = 20,
    parameter int SEG_SHIFT_W1 = 36
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_reset,  // own side in function reset
    input logic i_link_reset,  // own link down or in hot reset
    input logic i_contained,
    input logic i_epoch,  // containment epoch advances
    input logic [DATA_W-1:0] i_rx_tdata,
    input logic [KEEP_W-1:0] i_rx_tkeep,
    input logic i_rx_tlast,
    input logic i_rx_tvalid,
    output logic o_rx_tready,
    output logic o_np_grant,
    input cfg_state_t i_cfg_state,  // own side
    input logic i_all_ones,  // own side's CONT_CTRL.ALL_ONES
    input logic i_far_master_enable,  // Bus Master Enable of the far side
    output logic o_lookup_valid,
    output logic o_lookup_window,
    output logic [SEG_IDX_W-1:0] o_lookup_index,
    output logic [15:0] o_lookup_rid,
    output logic o_table_valid,
    output logic o_table_write,
    output logic [BAR0_DW_W-1:0] o_table_dw,
    output logic [1:0] o_table_dw_en,
    output logic [63:0] o_table_data,
    input logic i_seg_valid,
    input logic [SEG_BASE_W-1:0] i_seg_base,
    input logic i_rid_ok,
    input logic [1:0] i_table_hit,
    input logic [63:0] i_table_rdata,
    output logic o_p_hdr_valid,
    output p_desc_t o_p_hdr,
    output logic o_p_drop,  // counted write dropped after S3
    output logic o_pld_valid,
    output logic [DATA_W-1:0] o_pld_data,
    output logic o_pld_commit,
    output logic o_pld_abort,
    input logic [5:0] i_p_hdr_free,
    input logic [7:0] i_pld_free,
    output logic o_np_valid,
    output np_desc_t o_np_desc,
    input logic i_np_release,
    input logic i_cost_release_valid,  // the tag tracker let go of a read
    input logic [COST_W-1:0] i_cost_release,
    output logic o_cpl_valid,
    output tlp_hdr_t o_cpl_hdr,
    output logic [ARRIVAL_W-1:0] o_cpl_stamp,
    output logic o_cpl_beat_valid,
    output logic [DATA_W-1:0] o_cpl_beat_data,
    output logic o_cpl_beat_last,
    output logic o_cpl_abort,
    output logic o_loc_valid,
    output loc_req_t o_loc_req,
    input logic i_loc_release,
    output logic o_drop,  // posted write dropped by containment
    output logic o_cont_hdr_valid,  // TLP handled at ingress by containment
    output tlp_hdr_t o_cont_hdr,
    output logic o_idle  // no blocked TLP, no discard
);

  localparam int DELAY = 3;  // payload register stages, header beat S0 to S3
  localparam int BEAT_CNT_W = 7;  // payload beats of one Length, 0 to 64
  localparam int STAGE_CNT_W = 3;  // TLPs in S0 to S4
  localparam int PLD_DW_W = 64;  // payload DW0 and DW1, carried with the header
  localparam int UNSEEN_TLPS = 2;  // headers taken before the reserve counts them
  localparam int RESERVE_W = 8;
  localparam logic [63:0] WIN0_LOW = ~({64{1'b1}} << SEG_SHIFT_W0);  // offset in a segment
  localparam logic [63:0] WIN1_LOW = ~({64{1'b1}} << SEG_SHIFT_W1);

  // HEADER FIELD HELPERS
  function automatic logic [63:2] hdr_address(input logic is_4dw, input logic [31:0] dw2,
                                              input logic [31:2] dw3);
    if (is_4dw) begin
      return {dw2, dw3};
    end
    return {32'h0, dw2[31:2]};
  endfunction

  function automatic logic is_cfg_write(input logic [2:0] fmt, input logic [4:0] kind);
    return (fmt == FMT_3DW_DATA) && (kind == TYPE_CFG0);
  endfunction

  // STAGE REGISTERS
  logic tready_r;
  logic tready_nxt;
  logic body_r;  // inside a payload, past its first beat
  logic body_nxt;
  logic [BEAT_CNT_W-1:0] beats_left_r;
  logic [BEAT_CNT_W-1:0] beats_left_nxt;
  logic length_checked_r;
  logic length_checked_nxt;
  logic skip_r;  // rest of a TLP cut by a function reset, discarded through tlast
  logic skip_nxt;
  logic flush;  // function reset, every TLP in the pipeline is discarded

  logic s0_valid_r;
  logic s0_valid_nxt;
  tlp_hdr_t s0_hdr_r;
  logic s0_last_r;  // header beat carried tlast
  logic [BEAT_CNT_W-1:0] s0_beats_r;  // payload beats the Length asks for
  logic s0_checked_r;  // Length can be checked against the beats
  logic s0_blocked_r;  // window traffic handled at ingress by containment
  logic s0_blocked_nxt;

  logic s1_valid_r;
  tlp_hdr_t s1_hdr_r;
  logic [PLD_DW_W-1:0] s1_data_r;
  logic s1_has_pld_r;
  logic s1_length_error_r;
  logic s1_cfg_write_r;
  logic s1_blocked_r;

  logic s2_valid_r;
  tlp_hdr_t s2_hdr_r;
  logic [PLD_DW_W-1:0] s2_data_r;
  logic s2_has_pld_r;
  logic s2_cfg_write_r;
  logic s2_blocked_r;
  logic s2_peer_r;
  logic s2_malformed_r;
  logic s2_np_type_r;
  logic s2_posted_write_r;
  logic s2_bar0_r;
  logic s2_window_r;
  logic s2_completion_r;
  logic s2_window_sel_r;
  logic [SEG_IDX_W-1:0] s2_seg_index_r;
  loc_op_e s2_op_r;
  cause_e s2_cause_r;
  logic s2_non_posted_r;
  logic s2_abort_r;
  logic [1:0] s2_dw_valid_r;
  logic [1:0] s2_table_dw_en_r;

  logic s3_valid_r;
  tlp_hdr_t s3_hdr_r;
  logic [PLD_DW_W-1:0] s3_data_r;
  logic s3_has_pld_r;
  logic s3_cfg_write_r;
  logic s3_blocked_r;
  logic s3_peer_r;
  logic s3_malformed_r;
  logic s3_np_type_r;
  logic s3_posted_write_r;
  logic s3_bar0_r;
  logic s3_window_r;
  logic s3_completion_r;
  logic s3_window_sel_r;
  loc_op_e s3_op_r;
  cause_e s3_cause_r;
  logic s3_non_posted_r;
  logic s3_abort_r;
  logic [1:0] s3_dw_valid_r;

  logic s4_valid_r;
  logic s4_valid_nxt;
  tlp_hdr_t s4_hdr_r;
  logic [63:0] s4_data_r;
  logic [1:0] s4_table_hit_r;
  logic s4_cfg_write_r;
  logic s4_blocked_r;
  logic s4_malformed_r;
  logic s4_np_type_r;
  logic s4_forward_r;  // window write for the P queue
  logic s4_marker_r;  // peer write for the P queue
  logic s4_read_r;  // read for the NP queue
  logic s4_completion_r;
  logic s4_local_r;  // answered or consumed by cfg
  logic [ARRIVAL_W-1:0] s4_stamp_r;
  loc_op_e s4_op_r;
  cause_e s4_cause_r;
  logic s4_non_posted_r;
  logic s4_abort_r;
  logic [1:0] s4_dw_valid_r;
  logic [63:2] s4_address_r;
  logic [COST_W-1:0] s4_cost_small_r;  // answer beats at MPS 128
  logic [COST_W-1:0] s4_cost_large_r;  // answer beats at MPS 256
  logic s4_done_r;  // last payload beat has passed
  logic s4_done_nxt;
  logic s4_error_r;  // a later payload beat broke the Length
  logic s4_error_nxt;
  logic s4_blocked_nxt;
  logic s4_blocked_now;  // blocked, or blocked by the epoch of this cycle
  logic s4_counted;  // window or peer write, numbered in the P queue
  logic s4_dropped;  // counted write dropped by containment at its end

  logic [DELAY-1:0] pipe_valid_r;
  logic [DELAY-1:0] pipe_first_r;
  logic [DELAY-1:0] pipe_last_r;
  logic [DELAY-1:0] pipe_error_r;
  logic [DATA_W-1:0] pipe_data_r[DELAY];

  logic [ARRIVAL_W-1:0] p_count_r;  // writes routed to the P queue, wrapping
  logic [ARRIVAL_W-1:0] p_count_nxt;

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

  assign flush = i_func_reset;
  assign beat_take = i_rx_tvalid && o_rx_tready;
  assign take_skip = beat_take && skip_r;
  assign take_first = beat_take && s0_valid_r && !s0_last_r;
  assign take_body = beat_take && body_r;
  assign take_header = beat_take && !skip_r && !body_r && !(s0_valid_r && !s0_last_r);

  assign header_in_dw0 = i_rx_tdata[31:0];

  // DW3 of a 3 DW header is not part of the TLP and is cleared for the error log
  always_comb begin
    header_in = i_rx_tdata[HDR_W-1:0];
    if (!header_in_dw0.fmt[2] && !fmt_is_4dw(header_in_dw0.fmt)) begin
      header_in[3] = '0;
    end
  end

  // A beat breaks the Length when tlast comes early, or when the expected last beat
  // has no tlast. Every beat after that breaks it too, and the payload paths act on
  // the first one only.
  always_comb begin
    beats_expected = take_first ? s0_beats_r : beats_left_r;
    beat_checked = take_first ? s0_checked_r : length_checked_r;
    beat_error = beat_checked &&
        (i_rx_tlast ? (beats_expected != BEAT_CNT_W'(1)) : (beats_expected <= BEAT_CNT_W'(1)));
  end

  // A function reset discards the TLPs in the pipeline. On a link reset the controller
  // drops the TLP it was sending, and otherwise it still sends the rest of it once ready
  // rises, so those beats are skipped before the next header.
  always_comb begin
    body_nxt = body_r;
    beats_left_nxt = beats_left_r;
    length_checked_nxt = length_checked_r;
    skip_nxt = skip_r;
    if (flush) begin
      body_nxt = 1'b0;
      beats_left_nxt = '0;
      length_checked_nxt = 1'b0;
      skip_nxt = !i_link_reset && (skip_r || body_r || (s0_valid_r && !s0_last_r));
    end else if (take_skip) begin
      skip_nxt = !i_rx_tlast;
    end else if (take_first || take_body) begin
      body_nxt = !i_rx_tlast;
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

  // S0 HEADER BEAT
  tlp_dw0_t s0_dw0;
  logic s0_cfg_write;
  logic hold;  // a configuration write has not reached cfg yet
  logic s0_advance;

  assign s0_dw0 = s0_hdr_r[0];
  assign s0_cfg_write = is_cfg_write(s0_dw0.fmt, s0_dw0.kind);

  assign hold = (s1_valid_r && s1_cfg_write_r) || (s2_valid_r && s2_cfg_write_r) ||
      (s3_valid_r && s3_cfg_write_r) || (s4_valid_r && s4_cfg_write_r);
  assign s0_advance = s0_valid_r && !hold && !flush && (s0_last_r || take_first);
  assign s0_valid_nxt = !flush && (take_header || (s0_valid_r && !s0_advance));

  // A TLP is blocked when its header is taken while contained, and every TLP in the
  // pipeline is blocked when the epoch advances, including one taken in that cycle
  assign s0_blocked_nxt = take_header ? (i_contained || i_epoch) : (s0_blocked_r || i_epoch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r   <= 1'b0;
      s0_blocked_r <= 1'b0;
    end else begin
      s0_valid_r   <= s0_valid_nxt;
      s0_blocked_r <= s0_blocked_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_header) begin
      s0_hdr_r <= header_in;
      s0_last_r <= i_rx_tlast;
      s0_beats_r <= fmt_has_data(header_in_dw0.fmt) ? length_beats(header_in_dw0.length) : '0;
      s0_checked_r <= !header_in_dw0.fmt[2];
    end
  end

  // S1 DECODE
  tlp_dw0_t s1_dw0;
  logic [63:0] s1_address;
  logic d_malformed;
  logic d_np_type;
  logic d_posted_write;
  logic d_bar0;
  logic d_peer;
  logic d_window;
  logic d_completion;
  logic d_window_sel;
  logic [SEG_IDX_W-1:0] d_seg_index;
  loc_op_e d_op;
  cause_e d_cause;
  logic d_non_posted;
  logic d_abort;
  logic [1:0] d_dw_valid;
  logic [1:0] d_table_dw_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s1_blocked_r <= 1'b0;
    end else begin
      s1_valid_r   <= s0_advance;
      s1_blocked_r <= s0_blocked_r || i_epoch;
    end
  end

  // A header beat with tlast and a Fmt with data is short by its whole payload
  always_ff @(posedge i_clk) begin
    if (s0_advance) begin
      s1_hdr_r <= s0_hdr_r;
      s1_data_r <= take_first ? i_rx_tdata[PLD_DW_W-1:0] : '0;
      s1_has_pld_r <= !s0_last_r;
      s1_length_error_r <= s0_last_r ? (s0_checked_r && s0_beats_r != '0) : beat_error;
      s1_cfg_write_r <= s0_cfg_write;
    end
  end

  assign s1_dw0 = s1_hdr_r[0];
  assign s1_address = {hdr_address(fmt_is_4dw(s1_dw0.fmt), s1_hdr_r[2], s1_hdr_r[3][31:2]), 2'b00};

  tnb_rx_decode #(
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1)
  ) u_decode (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (s1_valid_r),
      .i_hdr         (s1_hdr_r),
      .i_address     (s1_address),
      .i_length_error(s1_length_error_r),
      .i_cfg_state   (i_cfg_state),
      .o_malformed   (d_malformed),
      .o_np_type     (d_np_type),
      .o_posted_write(d_posted_write),
      .o_bar0        (d_bar0),
      .o_peer        (d_peer),
      .o_window      (d_window),
      .o_completion  (d_completion),
      .o_window_sel  (d_window_sel),
      .o_seg_index   (d_seg_index),
      .o_op          (d_op),
      .o_cause       (d_cause),
      .o_non_posted  (d_non_posted),
      .o_abort       (d_abort),
      .o_dw_valid    (d_dw_valid),
      .o_table_dw_en (d_table_dw_en)
  );

  // S2 LOOKUP
  tlp_dw0_t s2_dw0;
  tlp_req_dw1_t s2_dw1;
  logic [31:0] s2_address_dw;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r   <= 1'b0;
      s2_blocked_r <= 1'b0;
    end else begin
      s2_valid_r   <= s1_valid_r && !flush;
      s2_blocked_r <= s1_blocked_r || i_epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_hdr_r <= s1_hdr_r;
      s2_data_r <= s1_data_r;
      s2_has_pld_r <= s1_has_pld_r;
      s2_cfg_write_r <= s1_cfg_write_r;
      s2_malformed_r <= d_malformed;
      s2_np_type_r <= d_np_type;
      s2_posted_write_r <= d_posted_write;
      s2_bar0_r <= d_bar0;
      s2_peer_r <= d_peer;
      s2_window_r <= d_window;
      s2_completion_r <= d_completion;
      s2_window_sel_r <= d_window_sel;
      s2_seg_index_r <= d_seg_index;
      s2_op_r <= d_op;
      s2_cause_r <= d_cause;
      s2_non_posted_r <= d_non_posted;
      s2_abort_r <= d_abort;
      s2_dw_valid_r <= d_dw_valid;
      s2_table_dw_en_r <= d_table_dw_en;
    end
  end

  assign s2_dw0 = s2_hdr_r[0];
  assign s2_dw1 = s2_hdr_r[1];
  assign s2_address_dw = fmt_is_4dw(s2_dw0.fmt) ? s2_hdr_r[3] : s2_hdr_r[2];

  assign o_lookup_valid = s2_valid_r && s2_window_r && !flush;
  assign o_lookup_window = s2_window_sel_r;
  assign o_lookup_index = s2_seg_index_r;
  assign o_lookup_rid = s2_dw1.requester_id;

  assign o_table_valid = s2_valid_r && s2_bar0_r && !flush;
  assign o_table_write = s2_posted_write_r;
  assign o_table_dw = s2_address_dw[BAR0_SHIFT-1:2];
  assign o_table_dw_en = s2_table_dw_en_r;
  assign o_table_data = s2_data_r;

  // S3 ROUTE
  tlp_dw0_t s3_dw0;
  logic s3_window_ok;
  logic s3_forward;
  logic s3_forward_write;
  logic s3_forward_read;
  logic s3_marker;
  logic s3_counted;
  logic s3_completion;
  loc_op_e s3_op;
  cause_e s3_cause;
  logic [63:2] s3_address;
  logic [63:2] s3_base;
  logic [63:2] s3_low_mask;
  logic [63:2] s3_translated;
  logic [63:0] s3_local_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      s3_blocked_r <= 1'b0;
    end else begin
      s3_valid_r   <= s2_valid_r && !flush;
      s3_blocked_r <= s2_blocked_r || i_epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_hdr_r <= s2_hdr_r;
      s3_data_r <= s2_data_r;
      s3_has_pld_r <= s2_has_pld_r;
      s3_cfg_write_r <= s2_cfg_write_r;
      s3_malformed_r <= s2_malformed_r;
      s3_np_type_r <= s2_np_type_r;
      s3_posted_write_r <= s2_posted_write_r;
      s3_bar0_r <= s2_bar0_r;
      s3_peer_r <= s2_peer_r;
      s3_window_r <= s2_window_r;
      s3_completion_r <= s2_completion_r;
      s3_window_sel_r <= s2_window_sel_r;
      s3_op_r <= s2_op_r;
      s3_cause_r <= s2_cause_r;
      s3_non_posted_r <= s2_non_posted_r;
      s3_abort_r <= s2_abort_r;
      s3_dw_valid_r <= s2_dw_valid_r;
    end
  end

  assign s3_dw0 = s3_hdr_r[0];
  // Containment comes before the window checks, so a blocked request is dropped or
  // answered even while the far side's function reset has cleared its Bus Master Enable
  assign s3_window_ok = i_seg_valid && i_rid_ok && i_far_master_enable;
  assign s3_forward = s3_valid_r && s3_window_r && (s3_window_ok || s3_blocked_r || i_epoch);
  assign s3_forward_write = s3_forward && s3_posted_write_r && !flush;
  assign s3_forward_read = s3_forward && !s3_posted_write_r;
  assign s3_marker = s3_valid_r && s3_peer_r && !flush;
  assign s3_counted = s3_forward_write || s3_marker;
  assign s3_completion = s3_valid_r && s3_completion_r && !flush;

  always_comb begin
    s3_op = s3_op_r;
    s3_cause = s3_cause_r;
    if (s3_window_r && !s3_window_ok && !s3_blocked_r && !i_epoch) begin
      s3_op = LOC_REFUSE;
      if (!i_seg_valid) begin
        s3_cause = CAUSE_INVALID_SEG;
      end else if (!i_rid_ok) begin
        s3_cause = CAUSE_RID_MISS;
      end else begin
        s3_cause = CAUSE_MASTER_OFF;
      end
    end
  end

  // Translation replaces the address bits at and above the segment shift, with no adder
  assign s3_address = hdr_address(fmt_is_4dw(s3_dw0.fmt), s3_hdr_r[2], s3_hdr_r[3][31:2]);
  assign s3_base = {i_seg_base, (SEG_SHIFT_MIN - 2)'(0)};
  assign s3_low_mask = s3_window_sel_r ? WIN1_LOW[63:2] : WIN0_LOW[63:2];
  assign s3_translated = (s3_base & ~s3_low_mask) | (s3_address & s3_low_mask);

  // A read's all-ones answer takes ceil(B / MPS) + ceil(B / 64) beats. With n = Length - 1,
  // where Length 0 wraps to 1023, ceil(Length / 2^k) is (n >> k) + 1.
  logic [       5:0] s3_blocks;  // (Length - 1) / 16
  logic [COST_W-1:0] s3_cost_small;
  logic [COST_W-1:0] s3_cost_large;

  assign s3_blocks = 6'((s3_dw0.length - 1'b1) >> 4);
  assign s3_cost_small = COST_W'(s3_blocks) + COST_W'(s3_blocks[5:1]) + COST_W'(2);
  assign s3_cost_large = COST_W'(s3_blocks) + COST_W'(s3_blocks[5:2]) + COST_W'(2);

  always_comb begin
    s3_local_data = s3_data_r;
    if (s3_bar0_r && !s3_posted_write_r) begin
      s3_local_data = i_table_rdata;
    end else if (s3_dw0.length == LENGTH_W'(1)) begin
      s3_local_data[63:32] = '0;
    end
  end

  // ORDERING STAMPS
  // Every write routed to the P queue here ends in exactly one push or one drop at S4,
  // in this order, which is how ord numbers them. Reads and completions take the count
  // of writes that passed S3 before them.
  assign p_count_nxt = p_count_r + ARRIVAL_W'(s3_counted);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_count_r <= '0;
    end else begin
      p_count_r <= p_count_nxt;
    end
  end

  // PAYLOAD DELAY
  logic pipe_first_out;
  logic pipe_body_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[DELAY-2:0], take_first || take_body};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_first_r <= {pipe_first_r[DELAY-2:0], take_first};
    pipe_last_r <= {pipe_last_r[DELAY-2:0], i_rx_tlast};
    pipe_error_r <= {pipe_error_r[DELAY-2:0], beat_error};
    pipe_data_r[0] <= i_rx_tdata;
    for (int stage = 1; stage < DELAY; stage++) begin
      pipe_data_r[stage] <= pipe_data_r[stage-1];
    end
  end

  assign pipe_first_out = pipe_valid_r[DELAY-1] && pipe_first_r[DELAY-1];
  assign pipe_body_out  = pipe_valid_r[DELAY-1] && !pipe_first_r[DELAY-1];

  tnb_rx_payload u_payload (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_write         (s3_counted),
      .i_drop          (s4_dropped),
      .i_completion    (s3_completion),
      .i_hdr           (s3_hdr_r),
      .i_stamp         (p_count_r),
      .i_has_pld       (s3_has_pld_r),
      .i_first         (pipe_first_out),
      .i_body          (pipe_body_out),
      .i_last          (pipe_last_r[DELAY-1]),
      .i_error         (pipe_error_r[DELAY-1]),
      .i_data          (pipe_data_r[DELAY-1]),
      .o_pld_valid     (o_pld_valid),
      .o_pld_data      (o_pld_data),
      .o_pld_commit    (o_pld_commit),
      .o_pld_abort     (o_pld_abort),
      .o_cpl_valid     (o_cpl_valid),
      .o_cpl_hdr       (o_cpl_hdr),
      .o_cpl_stamp     (o_cpl_stamp),
      .o_cpl_beat_valid(o_cpl_beat_valid),
      .o_cpl_beat_data (o_cpl_beat_data),
      .o_cpl_beat_last (o_cpl_beat_last),
      .o_cpl_abort     (o_cpl_abort)
  );

  // S4 OUTPUT
  tlp_dw0_t s4_dw0;
  tlp_req_dw1_t s4_dw1;
  logic s4_out;
  logic s4_error;
  logic s4_push;
  logic s4_cont;  // window traffic handled at ingress by containment
  logic [COST_W-1:0] s4_cost;

  // A function reset discards the TLP in S4 without a response. A write counted at S3
  // is dropped so that its number retires, and its beats are rolled back.
  assign s4_dw0 = s4_hdr_r[0];
  assign s4_dw1 = s4_hdr_r[1];
  assign s4_out = s4_valid_r && !flush && (s4_done_r || (pipe_body_out && pipe_last_r[DELAY-1]));
  assign s4_error = s4_error_r || (pipe_body_out && pipe_error_r[DELAY-1]);
  assign s4_blocked_now = s4_blocked_r || i_epoch;
  assign s4_counted = s4_forward_r || s4_marker_r;
  assign s4_dropped = s4_counted && s4_blocked_now;
  assign s4_push = s4_counted && !s4_error && !s4_blocked_now;
  assign s4_cont = s4_blocked_now && !s4_error && (s4_counted || s4_read_r);
  assign s4_valid_nxt = !flush && (s3_valid_r || (s4_valid_r && !s4_out));
  assign s4_blocked_nxt = s3_valid_r ? (s3_blocked_r || i_epoch) : s4_blocked_now;

  // The cost is taken at the MPS of the cycle the read is classified
  assign s4_cost = (mps_bytes(i_cfg_state.mps) == 9'd128) ? s4_cost_small_r : s4_cost_large_r;

  always_comb begin
    s4_done_nxt  = s4_done_r;
    s4_error_nxt = s4_error_r;
    if (s3_valid_r) begin
      s4_done_nxt  = !s3_has_pld_r || (pipe_first_out && pipe_last_r[DELAY-1]);
      s4_error_nxt = 1'b0;
    end else if (pipe_body_out) begin
      s4_done_nxt  = s4_done_r || pipe_last_r[DELAY-1];
      s4_error_nxt = s4_error_r || pipe_error_r[DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r   <= 1'b0;
      s4_done_r    <= 1'b0;
      s4_error_r   <= 1'b0;
      s4_blocked_r <= 1'b0;
    end else begin
      s4_valid_r   <= s4_valid_nxt;
      s4_done_r    <= s4_done_nxt;
      s4_error_r   <= s4_error_nxt;
      s4_blocked_r <= s4_blocked_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_hdr_r <= s3_hdr_r;
      s4_data_r <= s3_local_data;
      s4_table_hit_r <= s3_bar0_r ? i_table_hit : 2'b00;
      s4_cfg_write_r <= s3_cfg_write_r;
      s4_malformed_r <= s3_malformed_r;
      s4_np_type_r <= s3_np_type_r;
      s4_forward_r <= s3_forward_write;
      s4_marker_r <= s3_marker;
      s4_read_r <= s3_forward_read;
      s4_completion_r <= s3_completion_r;
      s4_local_r <= !s3_forward && !s3_completion_r && !s3_peer_r;
      s4_stamp_r <= p_count_r;
      s4_op_r <= s3_op;
      s4_cause_r <= s3_cause;
      s4_non_posted_r <= s3_non_posted_r;
      s4_abort_r <= s3_abort_r;
      s4_dw_valid_r <= s3_dw_valid_r;
      s4_address_r <= s3_peer_r ? {(64 - BAR0_SHIFT)'(0), s3_address[BAR0_SHIFT-1:2]} : s3_translated;
      s4_cost_small_r <= s3_cost_small;
      s4_cost_large_r <= s3_cost_large;
    end
  end

  assign o_p_hdr_valid = s4_out && s4_push;
  assign o_p_hdr.drop = 1'b0;
  assign o_p_hdr.marker = s4_marker_r;
  assign o_p_hdr.address = s4_address_r;
  assign o_p_hdr.length = s4_dw0.length;
  assign o_p_hdr.first_be = s4_dw1.first_be;
  assign o_p_hdr.last_be = s4_dw1.last_be;
  assign o_p_hdr.tc = s4_dw0.tc;
  assign o_p_hdr.ido = s4_dw0.ido;
  assign o_p_hdr.ro = s4_dw0.ro;
  assign o_p_hdr.ns = s4_dw0.ns;
  assign o_p_hdr.ep = s4_dw0.ep;
  assign o_p_hdr.beats = BEATS_W'(length_beats(s4_dw0.length));

  assign o_p_drop = s4_counted && ((s4_out && !s4_push) || (s4_valid_r && flush));

  // A blocked read keeps its place and its cost, and the tag tracker answers it
  assign o_np_valid = s4_out && s4_read_r;
  assign o_np_desc.answer_only = s4_blocked_now;
  assign o_np_desc.address = s4_address_r;
  assign o_np_desc.length = s4_dw0.length;
  assign o_np_desc.first_be = s4_dw1.first_be;
  assign o_np_desc.last_be = s4_dw1.last_be;
  assign o_np_desc.tc = s4_dw0.tc;
  assign o_np_desc.ido = s4_dw0.ido;
  assign o_np_desc.ro = s4_dw0.ro;
  assign o_np_desc.ns = s4_dw0.ns;
  assign o_np_desc.requester_id = s4_dw1.requester_id;
  assign o_np_desc.tag = {s4_dw0.tag9, s4_dw0.tag8, s4_dw1.tag};
  assign o_np_desc.cost = s4_cost;
  assign o_np_desc.stamp = s4_stamp_r;

  // A payload that broke its Length is logged by cfg as malformed, whatever its route
  assign o_loc_valid = s4_out && (s4_local_r || s4_error);
  assign o_loc_req.op = s4_error ? LOC_REFUSE : s4_op_r;
  assign o_loc_req.cause = s4_error ? CAUSE_MALFORMED : s4_cause_r;
  assign o_loc_req.non_posted = s4_non_posted_r && !s4_error;
  assign o_loc_req.abort = s4_abort_r && !s4_error;
  assign o_loc_req.hdr = s4_hdr_r;
  assign o_loc_req.dw_valid = s4_dw_valid_r;
  assign o_loc_req.data = s4_data_r;
  assign o_loc_req.table_hit = s4_table_hit_r;

  // CONTAINMENT
  assign o_drop = s4_out && s4_cont && s4_counted;
  assign o_cont_hdr_valid = s4_out && s4_cont;
  assign o_cont_hdr = s4_hdr_r;

  assign o_idle = !skip_r &&
      !((s0_valid_r && (s0_blocked_r || i_epoch)) || (s1_valid_r && (s1_blocked_r || i_epoch)) ||
        (s2_valid_r && (s2_blocked_r || i_epoch)) || (s3_valid_r && (s3_blocked_r || i_epoch)) ||
        (s4_valid_r && s4_blocked_now));

  // READY
  logic hold_nxt;
  logic [STAGE_CNT_W-1:0] in_flight;
  logic [RESERVE_W-1:0] reserve_tlps;
  logic room;

  // Every TLP in S0 to S4 may still take one header and a maximum payload from ord,
  // and up to two more headers are taken before this count sees them.
  assign in_flight = STAGE_CNT_W'(s0_valid_r) + STAGE_CNT_W'(s1_valid_r) +
      STAGE_CNT_W'(s2_valid_r) + STAGE_CNT_W'(s3_valid_r) + STAGE_CNT_W'(s4_valid_r);
  assign reserve_tlps = RESERVE_W'(in_flight) + RESERVE_W'(UNSEEN_TLPS);
  assign room = (RESERVE_W'(i_p_hdr_free) >= reserve_tlps) &&
      (RESERVE_W'(i_pld_free) >= RESERVE_W'(reserve_tlps * MAX_PAYLOAD_BEATS));

  assign hold_nxt = (s0_advance && s0_cfg_write) || (s1_valid_r && s1_cfg_write_r) ||
      (s2_valid_r && s2_cfg_write_r) || (s3_valid_r && s3_cfg_write_r) ||
      (s4_valid_r && !s4_out && s4_cfg_write_r);

  // A header in S0 behind a configuration write cannot advance, so no beat may follow it
  assign tready_nxt = room && !(hold_nxt && s0_valid_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b0;
    end else begin
      tready_r <= tready_nxt;
    end
  end

  // Reset gates the registered handshakes, so that no beat or grant counts at an edge
  // that resets the pipeline.
  assign o_rx_tready = tready_r && i_rst_n && !i_func_reset;

  // NON-POSTED GRANT
  tnb_rx_grant u_grant (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_func_reset        (i_func_reset),
      .i_mps               (i_cfg_state.mps),
      .i_all_ones          (i_all_ones),
      .i_classified        (s4_out && s4_np_type_r),
      .i_forwarded         (s4_read_r),
      .i_malformed         (s4_malformed_r || s4_error),
      .i_cost              (s4_cost),
      .i_np_release        (i_np_release),
      .i_loc_release       (i_loc_release),
      .i_cost_release_valid(i_cost_release_valid),
      .i_cost_release      (i_cost_release),
      .o_np_grant          (o_np_grant)
  );

  // UNUSED BITS
  // The RX tkeep is ignored because the Length gives the payload size
  logic unused_bits;

  assign unused_bits = ^{
    i_rx_tkeep,
    SIDE,
    header_in_dw0,
    s0_dw0,
    s1_dw0,
    s2_dw0,
    s2_dw1,
    s2_address_dw,
    s3_dw0,
    s4_dw0,
    s4_dw1
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [7:0] tlps_in_r;
  logic [7:0] tlps_out_r;
  logic commit_open_r;
  logic cpl_clean;  // completion leaves S4 with its Length kept
  logic cont_drop;  // counted write dropped by containment, without a log
  logic [ARRIVAL_W-1:0] p_outcomes_r;  // pushes and drops of counted writes
  logic [7:0] tlps_done;

  assign cpl_clean = s4_out && s4_completion_r && !s4_error;
  assign cont_drop = s4_out && s4_dropped && !s4_error;
  assign tlps_done = flush ? 8'(in_flight) :
      8'(o_loc_valid) + 8'(o_p_hdr_valid) + 8'(o_np_valid) + 8'(cpl_clean) + 8'(cont_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlps_in_r <= '0;
      tlps_out_r <= '0;
      commit_open_r <= 1'b0;
      p_outcomes_r <= '0;
    end else begin
      tlps_in_r <= tlps_in_r + 8'(take_header);
      tlps_out_r <= tlps_out_r + tlps_done;
      commit_open_r <= (commit_open_r || o_pld_commit) && !o_p_hdr_valid;
      p_outcomes_r <= p_outcomes_r + ARRIVAL_W'(o_p_hdr_valid || o_p_drop);
    end
  end

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rx_tready);

  a_ready_low_in_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_func_reset |-> !o_rx_tready && !o_np_grant);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_rx_tready,
        o_np_grant,
        o_loc_valid,
        o_p_hdr_valid,
        o_pld_valid,
        o_pld_abort,
        o_p_drop,
        o_np_valid,
        o_cpl_valid,
        o_cpl_beat_valid,
        o_cpl_abort,
        o_lookup_valid,
        o_table_valid,
        o_drop,
        o_cont_hdr_valid,
        o_idle,
        i_func_reset,
        i_link_reset,
        i_contained,
        i_epoch
      }
  ));

  a_first_beat_needs_s1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_first |-> !hold);

  a_header_needs_s0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_header |-> !s0_valid_r || s0_advance);

  a_body_leaves_s0_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_r |-> !s0_valid_r);

  a_first_beat_meets_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_first_out == (s3_valid_r && s3_has_pld_r));

  a_body_beat_has_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_body_out |-> s4_valid_r && !s4_done_r);

  a_s4_free_for_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> !s4_valid_r || s4_out);

  a_beat_only_in_kept_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pld_valid |-> !flush && ((s3_forward && s3_posted_write_r) ||
                                 (s4_valid_r && s4_counted && !s4_error_r)));

  // A counted write leaves S4 in the cycle of its commit, so a drop never meets a
  // committed payload
  a_commit_with_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_commit |-> o_p_hdr_valid);

  a_no_beat_with_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_abort |-> !o_pld_valid);

  a_header_pairs_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid |-> commit_open_r || o_pld_commit);

  a_commit_pairs_with_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_commit |-> !commit_open_r);

  a_forward_within_max_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid |-> o_p_hdr.beats != '0 && o_p_hdr.beats <= BEATS_W'(MAX_PAYLOAD_BEATS));

  a_one_output_per_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tlps_in_r - tlps_out_r) == 8'(in_flight));

  a_one_output_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_loc_valid, o_p_hdr_valid, o_np_valid, cpl_clean, cont_drop}
  ));

  a_drop_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_drop |-> o_loc_valid || o_drop || flush);

  a_push_or_drop_per_counted_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ARRIVAL_W'(p_count_r - p_outcomes_r) == ARRIVAL_W'(s4_valid_r && s4_counted));

  a_forwarded_read_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_valid |-> s4_np_type_r && !s4_malformed_r && !s4_error && !s4_cfg_write_r);

  a_completion_beat_has_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_beat_valid |-> o_cpl_valid ||
                           (s4_valid_r && s4_completion_r && !s4_done_r && !s4_error_r));

  a_completion_not_to_ord :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_cpl_beat_valid && o_pld_valid) && !(o_cpl_abort && o_pld_abort));

  a_no_header_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p_hdr_valid |-> i_p_hdr_free != '0);

  a_no_payload_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_valid |-> i_pld_free != '0);

  a_one_xlat_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lookup_valid && o_table_valid));

  // Function and link reset
  a_link_reset_in_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset |-> i_func_reset);

  a_func_reset_discards :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_func_reset |-> !o_p_hdr_valid && !o_np_valid && !o_loc_valid && !o_cpl_valid &&
                       !o_cpl_beat_valid && !o_pld_valid && !o_drop && !o_cont_hdr_valid &&
                       !o_lookup_valid && !o_table_valid);

  a_func_reset_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_func_reset |=> in_flight == '0 && pipe_valid_r == '0 && !body_r);

  a_link_reset_clears_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset |=> !skip_r);

  a_skip_only_after_func_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      skip_r
  ) |-> $past(
      i_func_reset
  ) && !$past(
      i_link_reset
  ));

  a_skip_takes_no_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_r |-> !take_header && !take_first && !take_body && !s0_valid_r);

  a_skip_ends_at_tlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_skip && i_rx_tlast && !flush |=> !skip_r);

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
      (i_rx_tlast ? (count_beat != count_wanted_r) : (count_beat >= count_wanted_r));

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
      take_header && i_rx_tlast |=>
      s0_checked_r == count_checked_r && (s0_beats_r != '0) == (count_wanted_r != '0));

  // Containment
  a_contained_header_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_header && (i_contained || i_epoch) && !flush |=> s0_blocked_r);

  a_epoch_blocks_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch |=> (!s0_valid_r || s0_blocked_r) && (!s1_valid_r || s1_blocked_r) &&
                  (!s2_valid_r || s2_blocked_r) && (!s3_valid_r || s3_blocked_r) &&
                  (!s4_valid_r || s4_blocked_r));

  a_blocked_write_not_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid |-> !s4_blocked_r && !i_epoch);

  a_blocked_read_answer_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_valid |-> o_np_desc.answer_only == (s4_blocked_r || i_epoch));

  a_drop_retires_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop |-> o_p_drop && o_cont_hdr_valid && !o_loc_valid && !o_p_hdr_valid);

  a_cont_hdr_for_window_traffic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cont_hdr_valid |-> o_drop || (o_np_valid && o_np_desc.answer_only));

  a_idle_means_nothing_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !skip_r && !(s4_valid_r && s4_blocked_r) && !(s0_valid_r && s0_blocked_r));

  // Markers
  a_marker_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid && o_p_hdr.marker |-> (o_p_hdr.length == LENGTH_W'(1) ||
                                           o_p_hdr.length == LENGTH_W'(2)) &&
                                          o_p_hdr.beats == BEATS_W'(1) &&
                                          o_p_hdr.address[63:BAR0_SHIFT] == '0 &&
                                          !o_p_hdr.ep && !o_p_hdr.drop);

  a_marker_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> !(s4_marker_r && (s4_forward_r || s4_read_r || s4_local_r ||
                                       s4_completion_r)));
`endif

endmodule
