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
    input logic i_init_flr,  // a function reset of an Initiate FLR begins in the next cycle
    input logic i_fail,  // own side failed in an event
    input logic i_fail_stall,  // that event is an egress stall of the own side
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
    output logic o_loc_kept,  // held through the reset of an Initiate FLR
    input logic i_loc_release,
    output logic o_drop,  // posted write dropped by containment
    output logic o_cont_hdr_valid,  // TLP handled at ingress by containment
    output tlp_hdr_t o_cont_hdr,
    output logic o_idle  // no blocked TLP, no discard
);

  localparam int BEAT_CNT_W = 7;  // payload beats of one Length, 0 to 64
  localparam int STAGE_CNT_W = 3;  // TLPs in S0 to S4
  localparam int PLD_DW_W = 64;  // payload DW0 and DW1, carried with the header
  localparam int UNSEEN_TLPS = 2;  // headers taken before the reserve counts them
  localparam int RESERVE_W = 8;
  localparam int HELD_SLOTS = 5;  // one per stage, S0 to S4
  localparam int HELD_W = $clog2(HELD_SLOTS + 1);

  function automatic logic is_cfg_write(input logic [2:0] fmt, input logic [4:0] kind);
    return (fmt == FMT_3DW_DATA) && (kind == TYPE_CFG0);
  endfunction

  // Every well-formed configuration request uses a grant
  function automatic logic is_cfg_request(input logic [2:0] fmt, input logic [4:0] kind);
    return (fmt inside {FMT_3DW, FMT_3DW_DATA}) && (kind inside {TYPE_CFG0, TYPE_CFG1});
  endfunction

  // Exactly the types that S1 decodes as non-posted, from Fmt and Type alone
  function automatic logic uses_grant(input logic [2:0] fmt, input logic [4:0] kind);
    return !fmt[2] && (((kind inside {TYPE_MEM, TYPE_MEM_LOCK}) && !fmt_has_data(fmt)) ||
                       ((kind inside {TYPE_IO, TYPE_CFG0, TYPE_CFG1}) && !fmt_is_4dw(fmt)) ||
                       ((kind inside {TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS}) && fmt_has_data(fmt)));
  endfunction

  // STAGE REGISTERS
  logic tready_r;
  logic tready_nxt;
  logic flush;  // function reset, every TLP in the pipeline is discarded

  // Held configuration requests
  logic flr_reset_r;  // this reset comes from an Initiate FLR
  logic capture;
  logic [HELD_SLOTS-1:0] held_valid_r;
  logic [HELD_SLOTS-1:0] held_valid_nxt;
  logic [HELD_SLOTS-1:0] stage_valid;
  tlp_hdr_t stage_hdr[HELD_SLOTS];
  tlp_dw0_t stage_dw0[HELD_SLOTS];
  tlp_hdr_t held_hdr_r[HELD_SLOTS];
  logic replay;
  logic [HELD_SLOTS-1:0] replay_slot;
  tlp_hdr_t replay_hdr;
  tlp_dw0_t replay_dw0;
  logic replay_cfg_write;
  logic [HELD_W-1:0] held_count;
  logic [HELD_W-1:0] replayed_r;  // replayed requests not yet out of S4
  logic [HELD_W-1:0] replayed_nxt;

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

  // INPUT BEATS
  logic take_header;
  logic take_first;
  logic take_body;
  logic beat_error;
  tlp_hdr_t header_in;
  logic [BEAT_CNT_W-1:0] header_beats;
  logic header_checked;
  logic body;
  logic skip;

  assign flush = i_func_reset;

  tnb_rx_beats #(
      .BEAT_CNT_W(BEAT_CNT_W)
  ) u_beats (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_link_reset    (i_link_reset),
      .i_tdata         (i_rx_tdata[HDR_W-1:0]),
      .i_tlast         (i_rx_tlast),
      .i_tvalid        (i_rx_tvalid),
      .i_tready        (o_rx_tready),
      .i_s0_valid      (s0_valid_r),
      .i_s0_last       (s0_last_r),
      .i_s0_beats      (s0_beats_r),
      .i_s0_checked    (s0_checked_r),
      .o_take_header   (take_header),
      .o_take_first    (take_first),
      .o_take_body     (take_body),
      .o_beat_error    (beat_error),
      .o_header        (header_in),
      .o_header_beats  (header_beats),
      .o_header_checked(header_checked),
      .o_body          (body),
      .o_skip          (skip)
  );

  // S0 HEADER BEAT
  tlp_dw0_t s0_dw0;
  logic s0_cfg_write;
  logic hold;  // a configuration write has not reached cfg yet
  logic s0_advance;

  // Later stages
  logic s2_valid;
  logic s2_blocked;
  logic s2_cfg_write;
  logic s2_traffic;
  tlp_hdr_t s2_hdr;
  logic s3_valid;
  logic s3_blocked;
  logic s3_traffic;
  logic s3_cfg_write;
  logic s3_has_pld;
  logic s4_valid;
  logic s4_out;
  logic s4_cfg_write;
  logic s4_blocked;
  logic s4_blocked_now;
  logic s4_traffic;

  assign s0_dw0 = s0_hdr_r[0];
  assign s0_cfg_write = is_cfg_write(s0_dw0.fmt, s0_dw0.kind);

  assign hold = (s1_valid_r && s1_cfg_write_r) || (s2_valid && s2_cfg_write) ||
      (s3_valid && s3_cfg_write) || (s4_valid && s4_cfg_write) || replay;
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
      s0_beats_r <= header_beats;
      s0_checked_r <= header_checked;
    end
  end

  // S1 HEADER AND FIRST BEAT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s1_blocked_r <= 1'b0;
    end else begin
      s1_valid_r   <= s0_advance || replay;
      s1_blocked_r <= (s0_blocked_r && !replay) || i_epoch;
    end
  end

  // Grants used in S0 and S1. A replayed request keeps its grant in the held count.
  logic s0_granted;
  logic s1_granted_r;

  assign s0_granted = s0_valid_r && uses_grant(s0_dw0.fmt, s0_dw0.kind);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_granted_r <= 1'b0;
    end else begin
      s1_granted_r <= s0_advance && s0_granted;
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
    end else if (replay) begin
      s1_hdr_r <= replay_hdr;
      s1_data_r <= '0;
      s1_has_pld_r <= 1'b0;
      s1_length_error_r <= 1'b0;
      s1_cfg_write_r <= replay_cfg_write;
    end
  end

  // S1 TO S3
  tlp_hdr_t s3_hdr;
  logic [63:0] s3_data;
  logic s3_malformed;
  logic s3_np_type;
  logic s3_posted_write;
  logic s3_bar0;
  logic s3_peer;
  logic s3_completion_type;
  logic s3_forward;
  logic s3_forward_write;
  logic s3_forward_read;
  logic s3_marker;
  logic s3_counted;
  logic s3_numbered;
  logic s3_completion;
  loc_op_e s3_op;
  cause_e s3_cause;
  logic s3_non_posted;
  logic s3_abort;
  logic [1:0] s3_dw_valid;
  logic [BAR0_SHIFT-1:2] s3_offset;
  logic [63:2] s3_translated;
  logic [COST_W-1:0] s3_cost_small;
  logic [COST_W-1:0] s3_cost_large;
  logic [ARRIVAL_W-1:0] p_count;  // writes routed to the P queue, wrapping

  tnb_rx_route #(
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1),
      .PLD_DW_W    (PLD_DW_W)
  ) u_route (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (flush),
      .i_epoch            (i_epoch),
      .i_cfg_state        (i_cfg_state),
      .i_far_master_enable(i_far_master_enable),
      .i_valid            (s1_valid_r),
      .i_blocked          (s1_blocked_r),
      .i_hdr              (s1_hdr_r),
      .i_data             (s1_data_r),
      .i_has_pld          (s1_has_pld_r),
      .i_length_error     (s1_length_error_r),
      .i_cfg_write        (s1_cfg_write_r),
      .o_lookup_valid     (o_lookup_valid),
      .o_lookup_window    (o_lookup_window),
      .o_lookup_index     (o_lookup_index),
      .o_lookup_rid       (o_lookup_rid),
      .o_table_valid      (o_table_valid),
      .o_table_write      (o_table_write),
      .o_table_dw         (o_table_dw),
      .o_table_dw_en      (o_table_dw_en),
      .o_table_data       (o_table_data),
      .i_seg_valid        (i_seg_valid),
      .i_seg_base         (i_seg_base),
      .i_rid_ok           (i_rid_ok),
      .i_table_rdata      (i_table_rdata),
      .o_s2_valid         (s2_valid),
      .o_s2_blocked       (s2_blocked),
      .o_s2_cfg_write     (s2_cfg_write),
      .o_s2_traffic       (s2_traffic),
      .o_s2_hdr           (s2_hdr),
      .o_valid            (s3_valid),
      .o_blocked          (s3_blocked),
      .o_traffic          (s3_traffic),
      .o_hdr              (s3_hdr),
      .o_data             (s3_data),
      .o_has_pld          (s3_has_pld),
      .o_cfg_write        (s3_cfg_write),
      .o_malformed        (s3_malformed),
      .o_np_type          (s3_np_type),
      .o_posted_write     (s3_posted_write),
      .o_bar0             (s3_bar0),
      .o_peer             (s3_peer),
      .o_completion_type  (s3_completion_type),
      .o_forward          (s3_forward),
      .o_forward_write    (s3_forward_write),
      .o_forward_read     (s3_forward_read),
      .o_marker           (s3_marker),
      .o_counted          (s3_counted),
      .o_numbered         (s3_numbered),
      .o_completion       (s3_completion),
      .o_op               (s3_op),
      .o_cause            (s3_cause),
      .o_non_posted       (s3_non_posted),
      .o_abort            (s3_abort),
      .o_dw_valid         (s3_dw_valid),
      .o_offset           (s3_offset),
      .o_translated       (s3_translated),
      .o_cost_small       (s3_cost_small),
      .o_cost_large       (s3_cost_large),
      .o_stamp            (p_count)
  );

  // S4 OUTPUT
  logic cpl_clean;  // completion leaves S4 with its Length kept
  logic cont_drop;  // counted write dropped by containment, without a log

  tnb_rx_output u_output (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_func_reset        (i_func_reset),
      .i_link_reset        (i_link_reset),
      .i_fail              (i_fail),
      .i_fail_stall        (i_fail_stall),
      .i_held              (held_count),
      .i_s0_granted        (s0_granted),
      .i_s1_granted        (s1_granted_r),
      .i_epoch             (i_epoch),
      .i_mps               (i_cfg_state.mps),
      .i_all_ones          (i_all_ones),
      .i_valid             (s3_valid),
      .i_blocked           (s3_blocked),
      .i_hdr               (s3_hdr),
      .i_data              (s3_data),
      .i_table_hit         (i_table_hit),
      .i_has_pld           (s3_has_pld),
      .i_cfg_write         (s3_cfg_write),
      .i_malformed         (s3_malformed),
      .i_np_type           (s3_np_type),
      .i_posted_write      (s3_posted_write),
      .i_bar0              (s3_bar0),
      .i_peer              (s3_peer),
      .i_completion_type   (s3_completion_type),
      .i_forward           (s3_forward),
      .i_forward_write     (s3_forward_write),
      .i_forward_read      (s3_forward_read),
      .i_marker            (s3_marker),
      .i_counted           (s3_counted),
      .i_numbered          (s3_numbered),
      .i_completion        (s3_completion),
      .i_op                (s3_op),
      .i_cause             (s3_cause),
      .i_non_posted        (s3_non_posted),
      .i_abort             (s3_abort),
      .i_dw_valid          (s3_dw_valid),
      .i_offset            (s3_offset),
      .i_translated        (s3_translated),
      .i_cost_small        (s3_cost_small),
      .i_cost_large        (s3_cost_large),
      .i_stamp             (p_count),
      .i_take_first        (take_first),
      .i_take_body         (take_body),
      .i_tlast             (i_rx_tlast),
      .i_beat_error        (beat_error),
      .i_tdata             (i_rx_tdata),
      .o_p_hdr_valid       (o_p_hdr_valid),
      .o_p_hdr             (o_p_hdr),
      .o_p_drop            (o_p_drop),
      .o_pld_valid         (o_pld_valid),
      .o_pld_data          (o_pld_data),
      .o_pld_commit        (o_pld_commit),
      .o_pld_abort         (o_pld_abort),
      .o_np_valid          (o_np_valid),
      .o_np_desc           (o_np_desc),
      .i_np_release        (i_np_release),
      .i_cost_release_valid(i_cost_release_valid),
      .i_cost_release      (i_cost_release),
      .o_cpl_valid         (o_cpl_valid),
      .o_cpl_hdr           (o_cpl_hdr),
      .o_cpl_stamp         (o_cpl_stamp),
      .o_cpl_beat_valid    (o_cpl_beat_valid),
      .o_cpl_beat_data     (o_cpl_beat_data),
      .o_cpl_beat_last     (o_cpl_beat_last),
      .o_cpl_abort         (o_cpl_abort),
      .o_loc_valid         (o_loc_valid),
      .o_loc_req           (o_loc_req),
      .i_loc_release       (i_loc_release),
      .o_drop              (o_drop),
      .o_cont_hdr_valid    (o_cont_hdr_valid),
      .o_cont_hdr          (o_cont_hdr),
      .o_np_grant          (o_np_grant),
      .o_s4_valid          (s4_valid),
      .o_s4_out            (s4_out),
      .o_s4_cfg_write      (s4_cfg_write),
      .o_s4_blocked        (s4_blocked),
      .o_s4_blocked_now    (s4_blocked_now),
      .o_s4_traffic        (s4_traffic),
      .o_cpl_clean         (cpl_clean),
      .o_cont_drop         (cont_drop)
  );

  // HELD CONFIGURATION REQUESTS
  // A function reset of an Initiate FLR keeps the configuration requests in S0 to S4, one slot
  // per stage with S4 in slot 0, and replays them into S1 oldest first once it ends. Each keeps
  // the grant it used, and cfg answers it with the ID from before the reset. A replayed write
  // comes without its payload, which cfg does not need because it applies no held write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flr_reset_r <= 1'b0;
    end else begin
      flr_reset_r <= i_init_flr;
    end
  end

  // A link down or hot reset in the same cycle leaves nothing to answer
  assign capture = flr_reset_r && i_func_reset && !i_link_reset;

  assign stage_hdr[0] = o_loc_req.hdr;
  assign stage_hdr[1] = s3_hdr;
  assign stage_hdr[2] = s2_hdr;
  assign stage_hdr[3] = s1_hdr_r;
  assign stage_hdr[4] = s0_hdr_r;

  always_comb begin
    for (int h = 0; h < HELD_SLOTS; h++) begin
      stage_dw0[h] = stage_hdr[h][0];
    end
    stage_valid[0] = s4_valid && is_cfg_request(stage_dw0[0].fmt, stage_dw0[0].kind);
    stage_valid[1] = s3_valid && is_cfg_request(stage_dw0[1].fmt, stage_dw0[1].kind);
    stage_valid[2] = s2_valid && is_cfg_request(stage_dw0[2].fmt, stage_dw0[2].kind);
    stage_valid[3] = s1_valid_r && is_cfg_request(stage_dw0[3].fmt, stage_dw0[3].kind);
    stage_valid[4] = s0_valid_r && is_cfg_request(stage_dw0[4].fmt, stage_dw0[4].kind);
  end

  assign replay = !i_func_reset && (held_valid_r != '0);
  assign replay_slot = held_valid_r & (~held_valid_r + 1'b1);

  always_comb begin
    replay_hdr = '0;
    for (int h = 0; h < HELD_SLOTS; h++) begin
      if (replay_slot[h]) begin
        replay_hdr = held_hdr_r[h];
      end
    end
  end

  assign replay_dw0 = replay_hdr[0];
  assign replay_cfg_write = is_cfg_write(replay_dw0.fmt, replay_dw0.kind);

  // Another event of the own side drops the held requests, as cfg drops their answers
  always_comb begin
    held_valid_nxt = held_valid_r & ~(replay ? replay_slot : '0);
    if (capture) begin
      held_valid_nxt = stage_valid;
    end else if (i_link_reset || i_fail) begin
      held_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= '0;
    end else begin
      held_valid_r <= held_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      held_hdr_r <= stage_hdr;
    end
  end

  always_comb begin
    held_count = '0;
    for (int h = 0; h < HELD_SLOTS; h++) begin
      held_count = held_count + HELD_W'(held_valid_nxt[h]);
    end
  end

  // The pipeline is in order and starts empty after the reset, so the replayed requests are the
  // first local outputs that follow it
  assign replayed_nxt = flush ? '0 :
      replayed_r + HELD_W'(replay) - HELD_W'(o_loc_valid && (replayed_r != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replayed_r <= '0;
    end else begin
      replayed_r <= replayed_nxt;
    end
  end

  assign o_loc_kept = o_loc_valid && (replayed_r != '0);

  // CONTAINMENT
  // From S2 on only window and peer TLPs count, so that configuration and BAR0 accesses while
  // contained, CONT_STATUS reads among them, do not hold the flush open.
  assign o_idle = !skip &&
      !((s0_valid_r && (s0_blocked_r || i_epoch)) || (s1_valid_r && (s1_blocked_r || i_epoch)) ||
        (s2_valid && (s2_blocked || i_epoch) && s2_traffic) ||
        (s3_valid && (s3_blocked || i_epoch) && s3_traffic) ||
        (s4_valid && s4_blocked_now && s4_traffic));

  // READY
  logic hold_nxt;
  logic [STAGE_CNT_W-1:0] in_flight;
  logic [RESERVE_W-1:0] reserve_tlps;
  logic room;

  // Every TLP in S0 to S4 may still take one header and a maximum payload from ord,
  // and up to two more headers are taken before this count sees them.
  assign in_flight = STAGE_CNT_W'(s0_valid_r) + STAGE_CNT_W'(s1_valid_r) +
      STAGE_CNT_W'(s2_valid) + STAGE_CNT_W'(s3_valid) + STAGE_CNT_W'(s4_valid);
  assign reserve_tlps = RESERVE_W'(in_flight) + RESERVE_W'(UNSEEN_TLPS);
  assign room = (RESERVE_W'(i_p_hdr_free) >= reserve_tlps) &&
      (RESERVE_W'(i_pld_free) >= RESERVE_W'(reserve_tlps * MAX_PAYLOAD_BEATS));

  assign hold_nxt = (s0_advance && s0_cfg_write) || (s1_valid_r && s1_cfg_write_r) ||
      (s2_valid && s2_cfg_write) || (s3_valid && s3_cfg_write) ||
      (s4_valid && !s4_out && s4_cfg_write) || (held_valid_nxt != '0) ||
      (replay && replay_cfg_write);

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

  // UNUSED BITS
  // The RX tkeep is ignored because the Length gives the payload size
  logic unused_bits;

  assign unused_bits = ^{
      i_rx_tkeep,
      SIDE,
      s0_dw0,
      replay_dw0,
      stage_dw0[0],
      stage_dw0[1],
      stage_dw0[2],
      stage_dw0[3],
      stage_dw0[4]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [7:0] tlps_in_r;
  logic [7:0] tlps_out_r;
  logic [7:0] tlps_done;

  assign tlps_done = flush ? 8'(in_flight) :
      8'(o_loc_valid) + 8'(o_p_hdr_valid) + 8'(o_np_valid) + 8'(cpl_clean) + 8'(cont_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlps_in_r  <= '0;
      tlps_out_r <= '0;
    end else begin
      tlps_in_r  <= tlps_in_r + 8'(take_header) + 8'(replay);
      tlps_out_r <= tlps_out_r + tlps_done;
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

  a_grant_use_matches_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid |-> s3_np_type == uses_grant(
      stage_dw0[1].fmt, stage_dw0[1].kind
  ));

  a_s1_granted_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_granted_r |-> s1_valid_r);

  a_first_beat_needs_s1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_first |-> !hold);

  a_header_needs_s0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_header |-> !s0_valid_r || s0_advance);

  a_one_output_per_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tlps_in_r - tlps_out_r) == 8'(in_flight));

  a_no_header_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p_hdr_valid |-> i_p_hdr_free != '0);

  a_no_payload_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_valid |-> i_pld_free != '0);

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
      i_func_reset |=> in_flight == '0 && !body);

  // Containment
  a_contained_header_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_header && (i_contained || i_epoch) && !flush |=> s0_blocked_r);

  a_epoch_blocks_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_epoch |=> (!s0_valid_r || s0_blocked_r) && (!s1_valid_r || s1_blocked_r) &&
                  (!s2_valid || s2_blocked) && (!s3_valid || s3_blocked) &&
                  (!s4_valid || s4_blocked));

  // Held configuration requests
  a_flr_reset_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flr_reset_r |-> i_func_reset);

  // While replaying, S1 to S4 hold only replayed requests
  a_held_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay |-> !s0_advance && in_flight == STAGE_CNT_W'(s0_valid_r) + STAGE_CNT_W'(replayed_r));

  a_kept_is_configuration :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loc_kept |-> is_cfg_request(
      stage_dw0[0].fmt, stage_dw0[0].kind
  ));

  a_idle_means_nothing_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !skip && !(s4_valid && s4_blocked && s4_traffic) && !(s0_valid_r && s0_blocked_r));
`endif

endmodule
