// Egress of one side: staged sources, credit gate, round-robin arbiter and the TX beat register.
module tnb_egr
  import tnb_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic       [    DATA_W-1:0] o_tx_tdata,
    output logic       [    KEEP_W-1:0] o_tx_tkeep,
    output logic                        o_tx_tlast,
    output logic                        o_tx_tvalid,
    input  logic                        i_tx_tready,
    input  logic       [  FC_HDR_W-1:0] i_fc_ph_limit,
    input  logic       [ FC_DATA_W-1:0] i_fc_pd_limit,
    input  logic       [  FC_HDR_W-1:0] i_fc_nph_limit,
    input  logic       [ FC_DATA_W-1:0] i_fc_npd_limit,
    input  logic       [  FC_HDR_W-1:0] i_fc_cplh_limit,
    input  logic       [ FC_DATA_W-1:0] i_fc_cpld_limit,
    input  logic                        i_fc_ph_infinite,
    input  logic                        i_fc_pd_infinite,
    input  logic                        i_fc_nph_infinite,
    input  logic                        i_fc_npd_infinite,
    input  logic                        i_fc_cplh_infinite,
    input  logic                        i_fc_cpld_infinite,
    input  cfg_state_t                  i_cfg_state,         // this side's own configuration state
    input  logic                        i_p_valid,
    input  p_desc_t                     i_p_desc,
    output logic                        o_p_pop,
    output logic                        o_p_retire,
    input  logic                        i_pld_valid,
    input  logic       [    DATA_W-1:0] i_pld_data,
    output logic                        o_pld_pop,
    output logic                        o_pld_trim,          // trim the posted payload FIFO
    output logic       [ P_PLD_PTR_W:0] o_pld_owed,          // posted FIFO beats still owed
    input  logic                        i_np_valid,
    input  np_desc_t                    i_np_desc,
    output logic                        o_np_pop,
    input  logic                        i_tag_ready,
    input  logic       [     TAG_W-1:0] i_tag,
    output logic                        o_issue_valid,
    output npt_issue_t                  o_issue,
    input  logic                        i_np_abandon,
    output logic                        o_np_started,
    output logic       [     TAG_W-1:0] o_np_started_tag,
    input  logic                        i_fcpl_valid,
    input  tlp_hdr_t                    i_fcpl_hdr,
    input  logic       [   BEATS_W-1:0] i_fcpl_beats,
    input  logic       [   BEAT_DW-1:0] i_fcpl_last_dw,
    output logic                        o_fcpl_pop,
    input  logic                        i_fcpl_pld_valid,
    input  logic       [    DATA_W-1:0] i_fcpl_pld_data,
    output logic                        o_fcpl_pld_pop,
    output logic                        o_fcpl_chosen,
    output logic                        o_fcpl_started,
    input  logic                        i_fcpl_recall,       // drop the staged forwarded head
    output logic                        o_fcpl_flush,        // forwarded stage and its pop dropped
    input  logic                        i_cpl_valid,
    input  loc_tlp_t                    i_cpl_tlp,
    output logic                        o_cpl_pop,
    input  logic                        i_msg_valid,
    input  loc_tlp_t                    i_msg_tlp,
    output logic                        o_msg_pop,
    output logic                        o_msg_chosen,
    output logic                        o_msg_started,
    input  logic                        i_msix_valid,
    input  loc_tlp_t                    i_msix_tlp,
    output logic                        o_msix_pop,
    output logic                        o_msix_started,
    output logic                        o_cpl_chosen,
    output logic                        o_cpl_started,
    input  logic                        i_link_reset,        // link down or hot reset, level
    input  logic                        i_func_reset,
    input  logic                        i_event,
    input  logic                        i_event_early,       // i_event of the next cycle
    input  logic                        i_fail,              // this side failed in the event
    input  logic                        i_fail_link,         // by link down or hot reset
    input  logic                        i_fail_stall,        // by its own egress stall
    input  logic       [STALL_US_W-1:0] i_stall_timeout_us,
    input  logic                        i_us_tick,
    output logic                        o_stall,
    output logic                        o_drop,
    output logic                        o_np_head_issued,
    output logic                        o_marker_valid,
    output logic       [ BAR0_DW_W-1:0] o_marker_dw,
    output logic       [           1:0] o_marker_dw_en,
    output logic       [          63:0] o_marker_data,
    output logic                        o_idle
);

  // SOURCES
  // A new source gets an index, a class and an instance below. A source pops its queue when it
  // takes the head into its own two-entry stage and offers the oldest entry, except that a read
  // leaves the NP queue only with its last piece. Posted writes and forwarded completions read
  // their payload from a FIFO, and the others carry it in the stage.
  localparam int SOURCES = 6;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int SRC_POSTED = 0;
  localparam int SRC_READ = 1;
  localparam int SRC_COMPLETION = 2;
  localparam int SRC_FORWARDED = 3;
  localparam int SRC_MESSAGE = 4;
  localparam int SRC_MSIX = 5;
  localparam fc_class_e SOURCE_CLASS[SOURCES] = '{FC_P, FC_NP, FC_CPL, FC_CPL, FC_P, FC_P};
  localparam logic [SOURCES-1:0] SOURCE_FIFO = SOURCES'((1 << SRC_POSTED) | (1 << SRC_FORWARDED));
  localparam logic [SOURCES-1:0] WINDOW = SOURCES'((1 << SRC_POSTED) | (1 << SRC_READ) |
                                                   (1 << SRC_FORWARDED));
  localparam int CLASSES = FC_CLASSES;
  localparam int INLINE_W = 64;
  localparam int TAG_LSB = 32 + 8;  // tag field in header DW1
  localparam int REFUNDS = 3;

  // CONTAINMENT CONTROL
  // No TLP is granted in the event cycle and the next, so every source and every unit that marks
  // its queues on the event sees the same set of granted TLPs. The cycle before the event is
  // blocked too. A header granted then would reach the port after the event behind the one that
  // waits in the register slice, which is one unstarted TLP more than the event allows. A TLP
  // granted before the event is sent, unless this side failed by link, in which case the TLP on
  // the port is cut and the chosen one is discarded, or by its own stall, in which case only the
  // chosen one is discarded.
  logic event_d_r;
  logic fail_event;
  logic stall_fail;
  logic link_cut;
  logic chosen_discard;
  logic tx_chosen_dropped;
  logic [SOURCE_W-1:0] tx_chosen_source;
  logic grant_block;
  logic local_flush;
  logic posted_free;
  logic posted_started;
  logic forwarded_free;
  logic decide;

  assign fail_event = i_event && i_fail;
  assign stall_fail = fail_event && i_fail_stall;
  assign link_cut = i_link_reset || (fail_event && i_fail_link);

  assign chosen_discard = (fail_event && i_fail_link) || stall_fail;
  assign grant_block = i_event_early || i_event || event_d_r || i_func_reset || i_link_reset;
  assign local_flush = fail_event || i_func_reset || i_link_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_d_r <= 1'b0;
    end else begin
      event_d_r <= i_event;
    end
  end

  // STAGED SOURCES
  logic       [  SOURCES-1:0]               stage_valid;
  tlp_hdr_t                                 stage_hdr                 [SOURCES];
  logic       [  SOURCES-1:0]               stage_4dw;
  logic       [  BEATS_W-1:0]               stage_beats               [SOURCES];
  logic       [  BEAT_DW-1:0]               stage_last_dw             [SOURCES];
  logic       [ INLINE_W-1:0]               stage_data                [SOURCES];
  logic                                     posted_retire;
  logic       [  SOURCES-1:0][LENGTH_W-1:0] need_dw;
  logic       [  SOURCES-1:0][LENGTH_W-1:0] need_dw_granted;
  logic       [  SOURCES-1:0]               grant;
  logic       [  SOURCES-1:0]               pop;
  logic       [  SOURCES-1:0]               advance;
  npt_issue_t                               read_issue;
  logic                                     posted_pld_pop;
  logic       [P_PLD_PTR_W:0]               posted_owed;
  logic                                     posted_drop_retire;
  logic                                     posted_drop;
  logic                                     tx_drop;
  logic                                     posted_advance;
  logic                                     posted_empty;
  logic                                     posted_waiting;
  logic                                     read_empty;
  logic                                     completion_waiting;
  logic                                     forwarded_empty;
  logic                                     forwarded_waiting;
  logic                                     forwarded_discard;
  logic                                     forwarded_advance;
  logic                                     unused_completion_advance;
  logic                                     unused_message_advance;
  logic                                     unused_msix_advance;
  logic                                     unused_completion_discard;
  logic                                     unused_completion_empty;
  logic                                     unused_message_discard;
  logic                                     unused_message_empty;
  logic                                     message_waiting;
  logic                                     unused_msix_discard;
  logic                                     unused_msix_empty;
  logic                                     msix_waiting;

  tnb_egr_post u_post (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg_state      (i_cfg_state),
      .i_valid          (i_p_valid),
      .i_desc           (i_p_desc),
      .o_pop            (pop[SRC_POSTED]),
      .i_event          (i_event),
      .i_fail           (i_fail),
      .i_pld_valid      (i_pld_valid),
      .i_pld_data       (i_pld_data[63:0]),
      .i_pld_free       (posted_free),
      .i_writes_started (posted_started),
      .i_tx_drop        (tx_drop),
      .o_pld_pop        (posted_pld_pop),
      .o_pld_owed       (posted_owed),
      .o_retire         (posted_drop_retire),
      .o_drop           (posted_drop),
      .o_marker_valid   (o_marker_valid),
      .o_marker_dw      (o_marker_dw),
      .o_marker_dw_en   (o_marker_dw_en),
      .o_marker_data    (o_marker_data),
      .o_empty          (posted_empty),
      .o_waiting        (posted_waiting),
      .o_advance        (posted_advance),
      .i_grant          (grant[SRC_POSTED]),
      .o_stage_valid    (stage_valid[SRC_POSTED]),
      .o_stage_hdr      (stage_hdr[SRC_POSTED]),
      .o_stage_4dw      (stage_4dw[SRC_POSTED]),
      .o_stage_beats    (stage_beats[SRC_POSTED]),
      .o_stage_last_dw  (stage_last_dw[SRC_POSTED]),
      .o_stage_retire   (posted_retire),
      .o_need_dw        (need_dw[SRC_POSTED]),
      .o_need_dw_granted(need_dw_granted[SRC_POSTED])
  );

  assign stage_data[SRC_POSTED] = '0;

  tnb_egr_np u_read (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg_state      (i_cfg_state),
      .i_valid          (i_np_valid),
      .i_desc           (i_np_desc),
      .o_pop            (pop[SRC_READ]),
      .i_abandon        (i_np_abandon),
      .i_event          (i_event),
      .i_hold           (i_event || event_d_r),
      .o_head_issued    (o_np_head_issued),
      .o_empty          (read_empty),
      .i_grant          (grant[SRC_READ]),
      .o_stage_valid    (stage_valid[SRC_READ]),
      .o_stage_hdr      (stage_hdr[SRC_READ]),
      .o_stage_4dw      (stage_4dw[SRC_READ]),
      .o_stage_issue    (read_issue),
      .o_need_dw        (need_dw[SRC_READ]),
      .o_need_dw_granted(need_dw_granted[SRC_READ])
  );

  assign stage_beats[SRC_READ]   = '0;
  assign stage_last_dw[SRC_READ] = '0;
  assign stage_data[SRC_READ]    = '0;

  tnb_egr_queue #(
      .INLINE(1'b1)
  ) u_completion (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_cpl_valid),
      .i_hdr            (i_cpl_tlp.hdr),
      .i_data           (i_cpl_tlp.data),
      .i_beats          ('0),
      .i_last_dw        ('0),
      .o_pop            (pop[SRC_COMPLETION]),
      .i_grant          (grant[SRC_COMPLETION]),
      .i_flush          (local_flush),
      .i_drop_head      (1'b0),
      .i_pld_valid      (1'b0),
      .i_pld_free       (1'b0),
      .o_pld_discard    (unused_completion_discard),
      .o_advance        (unused_completion_advance),
      .o_empty          (unused_completion_empty),
      .o_waiting        (completion_waiting),
      .o_stage_valid    (stage_valid[SRC_COMPLETION]),
      .o_stage_hdr      (stage_hdr[SRC_COMPLETION]),
      .o_stage_4dw      (stage_4dw[SRC_COMPLETION]),
      .o_stage_beats    (stage_beats[SRC_COMPLETION]),
      .o_stage_last_dw  (stage_last_dw[SRC_COMPLETION]),
      .o_stage_data     (stage_data[SRC_COMPLETION]),
      .o_need_dw        (need_dw[SRC_COMPLETION]),
      .o_need_dw_granted(need_dw_granted[SRC_COMPLETION])
  );

  tnb_egr_queue #(
      .INLINE(1'b0)
  ) u_forwarded (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_fcpl_valid),
      .i_hdr            (i_fcpl_hdr),
      .i_data           ('0),
      .i_beats          (i_fcpl_beats),
      .i_last_dw        (i_fcpl_last_dw),
      .o_pop            (pop[SRC_FORWARDED]),
      .i_grant          (grant[SRC_FORWARDED]),
      .i_flush          (local_flush),
      .i_drop_head      (i_fcpl_recall),
      .i_pld_valid      (i_fcpl_pld_valid),
      .i_pld_free       (forwarded_free),
      .o_pld_discard    (forwarded_discard),
      .o_advance        (forwarded_advance),
      .o_empty          (forwarded_empty),
      .o_waiting        (forwarded_waiting),
      .o_stage_valid    (stage_valid[SRC_FORWARDED]),
      .o_stage_hdr      (stage_hdr[SRC_FORWARDED]),
      .o_stage_4dw      (stage_4dw[SRC_FORWARDED]),
      .o_stage_beats    (stage_beats[SRC_FORWARDED]),
      .o_stage_last_dw  (stage_last_dw[SRC_FORWARDED]),
      .o_stage_data     (stage_data[SRC_FORWARDED]),
      .o_need_dw        (need_dw[SRC_FORWARDED]),
      .o_need_dw_granted(need_dw_granted[SRC_FORWARDED])
  );

  assign o_fcpl_flush = local_flush;

  tnb_egr_queue #(
      .INLINE(1'b1)
  ) u_message (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_msg_valid),
      .i_hdr            (i_msg_tlp.hdr),
      .i_data           (i_msg_tlp.data),
      .i_beats          ('0),
      .i_last_dw        ('0),
      .o_pop            (pop[SRC_MESSAGE]),
      .i_grant          (grant[SRC_MESSAGE]),
      .i_flush          (local_flush),
      .i_drop_head      (1'b0),
      .i_pld_valid      (1'b0),
      .i_pld_free       (1'b0),
      .o_pld_discard    (unused_message_discard),
      .o_advance        (unused_message_advance),
      .o_empty          (unused_message_empty),
      .o_waiting        (message_waiting),
      .o_stage_valid    (stage_valid[SRC_MESSAGE]),
      .o_stage_hdr      (stage_hdr[SRC_MESSAGE]),
      .o_stage_4dw      (stage_4dw[SRC_MESSAGE]),
      .o_stage_beats    (stage_beats[SRC_MESSAGE]),
      .o_stage_last_dw  (stage_last_dw[SRC_MESSAGE]),
      .o_stage_data     (stage_data[SRC_MESSAGE]),
      .o_need_dw        (need_dw[SRC_MESSAGE]),
      .o_need_dw_granted(need_dw_granted[SRC_MESSAGE])
  );

  tnb_egr_queue #(
      .INLINE(1'b1)
  ) u_msix (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (i_msix_valid),
      .i_hdr            (i_msix_tlp.hdr),
      .i_data           (i_msix_tlp.data),
      .i_beats          ('0),
      .i_last_dw        ('0),
      .o_pop            (pop[SRC_MSIX]),
      .i_grant          (grant[SRC_MSIX]),
      .i_flush          (local_flush),
      .i_drop_head      (1'b0),
      .i_pld_valid      (1'b0),
      .i_pld_free       (1'b0),
      .o_pld_discard    (unused_msix_discard),
      .o_advance        (unused_msix_advance),
      .o_empty          (unused_msix_empty),
      .o_waiting        (msix_waiting),
      .o_stage_valid    (stage_valid[SRC_MSIX]),
      .o_stage_hdr      (stage_hdr[SRC_MSIX]),
      .o_stage_4dw      (stage_4dw[SRC_MSIX]),
      .o_stage_beats    (stage_beats[SRC_MSIX]),
      .o_stage_last_dw  (stage_last_dw[SRC_MSIX]),
      .o_stage_data     (stage_data[SRC_MSIX]),
      .o_need_dw        (need_dw[SRC_MSIX]),
      .o_need_dw_granted(need_dw_granted[SRC_MSIX])
  );

  // CREDIT GATE
  logic [CLASSES-1:0][ FC_HDR_W-1:0] hdr_limit;
  logic [CLASSES-1:0][FC_DATA_W-1:0] data_limit;
  logic [CLASSES-1:0]                hdr_infinite;
  logic [CLASSES-1:0]                data_infinite;
  logic [SOURCES-1:0]                credit_ok;
  logic [REFUNDS-1:0]                refund_valid;
  logic [REFUNDS-1:0][ SOURCE_W-1:0] refund_source;
  logic [REFUNDS-1:0][ LENGTH_W-1:0] refund_dw;

  always_comb begin
    hdr_limit[FC_P]       = i_fc_ph_limit;
    hdr_limit[FC_NP]      = i_fc_nph_limit;
    hdr_limit[FC_CPL]     = i_fc_cplh_limit;
    data_limit[FC_P]      = i_fc_pd_limit;
    data_limit[FC_NP]     = i_fc_npd_limit;
    data_limit[FC_CPL]    = i_fc_cpld_limit;
    hdr_infinite[FC_P]    = i_fc_ph_infinite;
    hdr_infinite[FC_NP]   = i_fc_nph_infinite;
    hdr_infinite[FC_CPL]  = i_fc_cplh_infinite;
    data_infinite[FC_P]   = i_fc_pd_infinite;
    data_infinite[FC_NP]  = i_fc_npd_infinite;
    data_infinite[FC_CPL] = i_fc_cpld_infinite;
  end

  tnb_egr_credit #(
      .SOURCES     (SOURCES),
      .SOURCE_CLASS(SOURCE_CLASS),
      .REFUNDS     (REFUNDS)
  ) u_credit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hdr_limit      (hdr_limit),
      .i_data_limit     (data_limit),
      .i_hdr_infinite   (hdr_infinite),
      .i_data_infinite  (data_infinite),
      .i_need_dw        (need_dw),
      .i_need_dw_granted(need_dw_granted),
      .i_grant          (grant),
      .i_advance        (advance),
      .i_refund_valid   (refund_valid),
      .i_refund_source  (refund_source),
      .i_refund_dw      (refund_dw),
      .o_ok             (credit_ok)
  );

  // TX BEATS
  logic                 started;
  logic [ SOURCE_W-1:0] started_source;
  logic                 started_retire;
  logic                 cut_retire;
  logic                 discard_retire;
  logic                 tx_pld_pop;
  logic [P_PLD_PTR_W:0] tx_posted_owed;
  logic                 tx_fcpl_pld_pop;
  logic                 tx_waiting;
  logic                 tx_window_busy;

  tnb_egr_tx #(
      .SOURCES      (SOURCES),
      .SRC_POSTED   (SRC_POSTED),
      .SRC_READ     (SRC_READ),
      .SRC_FORWARDED(SRC_FORWARDED),
      .SOURCE_FIFO  (SOURCE_FIFO),
      .WINDOW       (WINDOW)
  ) u_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_tx_tdata      (o_tx_tdata),
      .o_tx_tkeep      (o_tx_tkeep),
      .o_tx_tlast      (o_tx_tlast),
      .o_tx_tvalid     (o_tx_tvalid),
      .i_tx_tready     (i_tx_tready),
      .o_decide        (decide),
      .i_grant         (grant),
      .i_stage_hdr     (stage_hdr),
      .i_stage_4dw     (stage_4dw),
      .i_stage_beats   (stage_beats),
      .i_stage_last_dw (stage_last_dw),
      .i_stage_data    (stage_data),
      .i_posted_retire (posted_retire),
      .i_tag           (i_tag),
      .i_pld_valid     (i_pld_valid),
      .i_pld_data      (i_pld_data),
      .o_pld_pop       (tx_pld_pop),
      .i_fcpl_pld_valid(i_fcpl_pld_valid),
      .i_fcpl_pld_data (i_fcpl_pld_data),
      .o_fcpl_pld_pop  (tx_fcpl_pld_pop),
      .i_link_reset    (i_link_reset),
      .i_link_cut      (link_cut),
      .i_link_failed   (chosen_discard),
      .o_chosen_dropped(tx_chosen_dropped),
      .o_chosen_source (tx_chosen_source),
      .o_started       (started),
      .o_started_source(started_source),
      .o_started_retire(started_retire),
      .o_cut_retire    (cut_retire),
      .o_discard_retire(discard_retire),
      .o_posted_free   (posted_free),
      .o_posted_started(posted_started),
      .o_posted_owed   (tx_posted_owed),
      .o_forwarded_free(forwarded_free),
      .o_waiting       (tx_waiting),
      .o_window_busy   (tx_window_busy),
      .o_refund_valid  (refund_valid),
      .o_refund_source (refund_source),
      .o_refund_dw     (refund_dw)
  );

  assign tx_drop = cut_retire || discard_retire;

  // ROUND ROBIN
  // A read piece is offered only while the tag tracker shows a ready tag.
  logic [ SOURCES-1:0] offer;
  logic [ SOURCES-1:0] request;
  logic [ SOURCES-1:0] request_after;
  logic [ SOURCES-1:0] candidates;
  logic [ SOURCES-1:0] pick;
  logic [SOURCE_W-1:0] last_grant_r;

  always_comb begin
    offer = '1;
    offer[SRC_READ] = i_tag_ready;
    request = stage_valid & credit_ok & offer;
    for (int s = 0; s < SOURCES; s++) begin
      request_after[s] = request[s] && (SOURCE_W'(s) > last_grant_r);
    end
    candidates = (request_after != '0) ? request_after : request;
    pick = candidates & (~candidates + 1'b1);
    grant = (decide && !grant_block) ? pick : '0;
    advance = grant;
    advance[SRC_POSTED] = grant[SRC_POSTED] || posted_advance;
    advance[SRC_FORWARDED] = grant[SRC_FORWARDED] || forwarded_advance;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (grant[s]) begin
          last_grant_r <= SOURCE_W'(s);
        end
      end
    end
  end

  // CHOSEN TLP DROPPED ON A STALL
  // A read piece, local completion, error message or forwarded completion discarded on a stall
  // never starts, so its start is reported once after the event, in a cycle without a real start.
  // This runs the tag timer of the read and takes the TLP out of the counts its source keeps of
  // TLPs granted and not started. The emission keeps its chosen completions past the event,
  // because those ahead of the dropped one still start. MSI-X writes need none, because the
  // message block drops its own at the event.
  logic                stall_hold_r;  // the TLP on the port at a stall has not ended
  logic                chosen_dropped;
  logic                owed_start;
  logic                owed_r;  // a start is owed to the dropped chosen TLP
  logic                owed_nxt;
  logic [SOURCE_W-1:0] owed_source_r;
  logic                owed_now;
  logic [   TAG_W-1:0] chosen_tag_r;

  assign chosen_dropped = stall_fail && tx_chosen_dropped;
  assign owed_start = chosen_dropped && ((tx_chosen_source == SOURCE_W'(SRC_READ)) ||
      (tx_chosen_source == SOURCE_W'(SRC_COMPLETION)) ||
      (tx_chosen_source == SOURCE_W'(SRC_MESSAGE)) ||
      (tx_chosen_source == SOURCE_W'(SRC_FORWARDED)));
  assign owed_nxt = (owed_r && started) || owed_start;
  assign owed_now = owed_r && !started;

  always_ff @(posedge i_clk) begin
    if (owed_start) begin
      owed_source_r <= tx_chosen_source;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_hold_r <= 1'b0;
      owed_r       <= 1'b0;
    end else begin
      owed_r <= owed_nxt;
      if (stall_fail) begin
        stall_hold_r <= 1'b1;
      end else if (link_cut || !o_tx_tvalid) begin
        stall_hold_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant[SRC_READ]) begin
      chosen_tag_r <= i_tag;
    end
  end

  // STARTED HEADERS
  assign o_drop = tx_drop || posted_drop;
  assign o_np_started = (started && (started_source == SOURCE_W'(SRC_READ))) ||
      (owed_now && (owed_source_r == SOURCE_W'(SRC_READ)));
  assign o_np_started_tag = started ? o_tx_tdata[TAG_LSB+:TAG_W] : chosen_tag_r;
  assign o_fcpl_started = (started && (started_source == SOURCE_W'(SRC_FORWARDED))) ||
      (owed_now && (owed_source_r == SOURCE_W'(SRC_FORWARDED)));
  assign o_fcpl_chosen = grant[SRC_FORWARDED];
  assign o_msg_chosen = grant[SRC_MESSAGE];
  assign o_msg_started = (started && (started_source == SOURCE_W'(SRC_MESSAGE))) ||
      (owed_now && (owed_source_r == SOURCE_W'(SRC_MESSAGE)));
  assign o_cpl_chosen = grant[SRC_COMPLETION];
  assign o_cpl_started = (started && (started_source == SOURCE_W'(SRC_COMPLETION))) ||
      (owed_now && (owed_source_r == SOURCE_W'(SRC_COMPLETION)));
  assign o_msix_started = started && (started_source == SOURCE_W'(SRC_MSIX));

  // POPS AND ISSUE
  assign o_p_pop = pop[SRC_POSTED];
  assign o_np_pop = pop[SRC_READ];
  assign o_cpl_pop = pop[SRC_COMPLETION];
  assign o_fcpl_pop = pop[SRC_FORWARDED];
  assign o_msg_pop = pop[SRC_MESSAGE];
  assign o_msix_pop = pop[SRC_MSIX];
  assign o_pld_pop = tx_pld_pop || posted_pld_pop;

  // RETIRES
  // After this side fails, the posted source retires dropped writes and kept markers without
  // waiting for the writes left on TX, so a header taken by the port or a chosen write discarded
  // can retire in the same cycle. ord takes one retire per cycle, and the others wait here for
  // cycles without one.
  localparam int RETIRE_W = 2;

  logic [RETIRE_W-1:0] retire_new;
  logic [RETIRE_W-1:0] retire_wait_r;
  logic [RETIRE_W-1:0] retire_wait_nxt;

  assign retire_new = RETIRE_W'(started_retire) + RETIRE_W'(tx_drop) +
      RETIRE_W'(posted_drop_retire);
  assign o_p_retire = (retire_new != '0) || (retire_wait_r != '0);
  assign retire_wait_nxt = retire_wait_r + retire_new - RETIRE_W'(o_p_retire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_wait_r <= '0;
    end else begin
      retire_wait_r <= retire_wait_nxt;
    end
  end

  // PAYLOAD TRIM
  // In the cycle after an event every entry it dropped is marked and a chosen TLP it discarded is
  // known, so the beats still owed are counted then
  assign o_pld_trim = event_d_r;
  assign o_pld_owed = posted_owed + tx_posted_owed;
  assign o_fcpl_pld_pop = tx_fcpl_pld_pop || forwarded_discard;
  assign o_issue_valid = grant[SRC_READ];
  assign o_issue = read_issue;

  // STALL TIMER AND IDLE
  // A TLP held behind the beats of a dropped entry or a due marker is not offered, but it waits for
  // TX all the same, so each source that can hold one reports its own waiting entries
  logic waiting;
  logic queue_waiting;

  assign queue_waiting = completion_waiting || forwarded_waiting || message_waiting || msix_waiting;
  assign waiting = stage_valid[SRC_READ] || posted_waiting || queue_waiting || tx_waiting;

  tnb_egr_stall u_stall (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_waiting   (waiting),
      .i_started   (started),
      .i_link_reset(i_link_reset),
      .i_func_reset(i_func_reset),
      .i_timeout_us(i_stall_timeout_us),
      .i_us_tick   (i_us_tick),
      .o_stall     (o_stall)
  );

  // After a stall the beats left in the TX register slice hold the flush until the port has taken
  // them. That is the TLP on the port and, behind its last beat, the header of the next one.
  assign o_idle = posted_empty && read_empty && forwarded_empty && posted_free && forwarded_free &&
      !tx_window_busy && !stall_hold_r && (retire_wait_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each source offers only TLPs of its own credit class
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_check
    tlp_dw0_t stage_dw0;
    logic     stage_has_data;
    logic     posted_kind;
    logic     completion_kind;
    logic     unused_stage_dw0;

    assign stage_dw0 = tlp_dw0_t'(stage_hdr[s][0]);
    assign unused_stage_dw0 = ^stage_dw0[23:0];
    assign stage_has_data = fmt_has_data(stage_dw0.fmt);
    assign posted_kind = (stage_dw0.kind[4:3] == TYPE_MSG_HI) ||
        (stage_dw0.kind == TYPE_MEM && stage_has_data);
    assign completion_kind = (stage_dw0.kind == TYPE_CPL) || (stage_dw0.kind == TYPE_CPL_LOCK);

    a_class_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_valid[s] |-> (SOURCE_CLASS[s] == FC_P) ? posted_kind :
                           (SOURCE_CLASS[s] == FC_CPL) ? completion_kind :
                                                         !posted_kind && !completion_kind);
  end

  // Each started pulse names a header of its own source, decoded from the header beat
  tlp_dw0_t sva_dw0;
  logic     sva_has_data;
  logic     sva_posted_write;
  logic     sva_read;
  logic     sva_completion;
  logic     unused_sva_dw0;

  assign sva_dw0 = tlp_dw0_t'(o_tx_tdata[31:0]);
  assign unused_sva_dw0 = ^sva_dw0[28:10];
  assign sva_has_data = fmt_has_data(sva_dw0.fmt);
  assign sva_posted_write = sva_has_data && (sva_dw0.kind == TYPE_MEM);
  assign sva_read = !sva_has_data && (sva_dw0.kind == TYPE_MEM);
  assign sva_completion = (sva_dw0.kind == TYPE_CPL) || (sva_dw0.kind == TYPE_CPL_LOCK);

  a_retire_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_retire |-> sva_posted_write);

  a_np_started_is_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_started && started |-> sva_read && o_tx_tdata[TAG_LSB+TAG_W+:8-TAG_W] == '0);

  a_fcpl_started_is_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fcpl_started && started |-> sva_completion);

  a_msg_started_is_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg_started && started |-> sva_dw0.kind[4:3] == TYPE_MSG_HI);

  a_p_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p_pop |-> i_p_valid);

  a_pld_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_pop |-> i_pld_valid);

  a_np_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_np_pop |-> i_np_valid);

  a_fcpl_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fcpl_pop |-> i_fcpl_valid);

  a_fcpl_pld_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fcpl_pld_pop |-> i_fcpl_pld_valid);

  a_cpl_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_pop |-> i_cpl_valid);

  a_msg_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msg_pop |-> i_msg_valid);

  a_issue_with_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> i_tag_ready);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);

  // Containment

  a_no_grant_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_block |-> grant == '0);

  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cut_retire, discard_retire, posted_drop}
  ));

  // At most two writes are left on TX after this side fails, one in the slice and one chosen
  logic [RETIRE_W:0] sva_retire_wait;

  assign sva_retire_wait = (RETIRE_W + 1)'(retire_wait_r) + (RETIRE_W + 1)'(retire_new) -
      (RETIRE_W + 1)'(o_p_retire);

  a_retire_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_retire_wait <= (RETIRE_W + 1)'(2));

  a_drop_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> o_p_retire);

  a_marker_no_retire_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_marker_valid |-> o_p_retire && !o_drop);

  a_local_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_event |=> !stage_valid[SRC_COMPLETION] && !stage_valid[SRC_MESSAGE] &&
      !stage_valid[SRC_MSIX] && !stage_valid[SRC_FORWARDED]);

  a_cpl_started_is_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_started && started |-> sva_completion);

  // Stall discard

  a_stall_discard_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chosen_discard |-> grant == '0 ##1 grant == '0);

  a_owed_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_now |=> !owed_r);

  a_chosen_dropped_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_dropped |-> i_func_reset);

  a_msix_started_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_started |-> sva_posted_write && sva_dw0.length == LENGTH_W'(1));

  a_msix_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msix_pop |-> i_msix_valid);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !stage_valid[SRC_POSTED] && !stage_valid[SRC_READ] &&
      !stage_valid[SRC_FORWARDED] && !o_pld_pop);

  a_engine_after_chosen_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) posted_pld_pop |-> posted_free);

  a_discard_after_chosen_completions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forwarded_discard |-> forwarded_free);

  // Stall timer

  a_posted_offer_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid[SRC_POSTED] |-> posted_waiting);

  a_offer_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid != '0 |-> waiting);

  a_forwarded_empty_none_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) forwarded_empty |-> !forwarded_waiting);
`endif

endmodule
