// Egress of one side: staged sources, credit gate, round-robin arbiter and the TX beat register.
module tnb_egr
  import tnb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic       [   DATA_W-1:0] o_tx_tdata,
    output logic       [   KEEP_W-1:0] o_tx_tkeep,
    output logic                       o_tx_tlast,
    output logic                       o_tx_tvalid,
    input  logic                       i_tx_tready,
    input  logic       [ FC_HDR_W-1:0] i_fc_ph_limit,
    input  logic       [FC_DATA_W-1:0] i_fc_pd_limit,
    input  logic       [ FC_HDR_W-1:0] i_fc_nph_limit,
    input  logic       [FC_DATA_W-1:0] i_fc_npd_limit,
    input  logic       [ FC_HDR_W-1:0] i_fc_cplh_limit,
    input  logic       [FC_DATA_W-1:0] i_fc_cpld_limit,
    input  logic                       i_fc_ph_infinite,
    input  logic                       i_fc_pd_infinite,
    input  logic                       i_fc_nph_infinite,
    input  logic                       i_fc_npd_infinite,
    input  logic                       i_fc_cplh_infinite,
    input  logic                       i_fc_cpld_infinite,
    input  cfg_state_t                 i_cfg_state,         // this side's own configuration state
    input  logic                       i_p_valid,
    input  p_desc_t                    i_p_desc,
    output logic                       o_p_pop,
    output logic                       o_p_retire,
    input  logic                       i_pld_valid,
    input  logic       [   DATA_W-1:0] i_pld_data,
    output logic                       o_pld_pop,
    input  logic                       i_np_valid,
    input  np_desc_t                   i_np_desc,
    output logic                       o_np_pop,
    input  logic                       i_tag_ready,
    input  logic       [    TAG_W-1:0] i_tag,
    output logic                       o_issue_valid,
    output npt_issue_t                 o_issue,
    input  logic                       i_np_abandon,
    output logic                       o_np_started,
    output logic       [    TAG_W-1:0] o_np_started_tag,
    input  logic                       i_fcpl_valid,
    input  tlp_hdr_t                   i_fcpl_hdr,
    input  logic       [  BEATS_W-1:0] i_fcpl_beats,
    input  logic       [  BEAT_DW-1:0] i_fcpl_last_dw,
    output logic                       o_fcpl_pop,
    input  logic                       i_fcpl_pld_valid,
    input  logic       [   DATA_W-1:0] i_fcpl_pld_data,
    output logic                       o_fcpl_pld_pop,
    output logic                       o_fcpl_started,
    input  logic                       i_cpl_valid,
    input  loc_tlp_t                   i_cpl_tlp,
    output logic                       o_cpl_pop,
    input  logic                       i_msg_valid,
    input  loc_tlp_t                   i_msg_tlp,
    output logic                       o_msg_pop,
    output logic                       o_msg_started,
    input  logic                       i_msix_valid,
    input  loc_tlp_t                   i_msix_tlp,
    output logic                       o_msix_pop,
    output logic                       o_msix_started,
    output logic                       o_cpl_started,
    input  logic                       i_link_reset,        // link down or hot reset, level
    input  logic                       i_func_reset,
    input  logic                       i_event,
    input  logic                       i_fail,              // this side failed in the event
    input  logic                       i_fail_link,         // by link down or hot reset
    input  logic       [STALL_US_W-1:0] i_stall_timeout_us,
    input  logic                       i_us_tick,
    output logic                       o_stall,
    output logic                       o_drop,
    output logic                       o_np_head_issued,
    output logic                       o_marker_valid,
    output logic       [ BAR0_DW_W-1:0] o_marker_dw,
    output logic       [           1:0] o_marker_dw_en,
    output logic       [          63:0] o_marker_data,
    output logic                       o_idle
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
  localparam int CLASSES = FC_CLASSES;
  localparam int INLINE_W = 64;
  localparam int TAG_LSB = 32 + 8;  // tag field in header DW1

  localparam logic [KEEP_W-1:0] KEEP_HDR_3DW = KEEP_W'(16'h0FFF);
  localparam logic [KEEP_W-1:0] KEEP_HDR_4DW = KEEP_W'(16'hFFFF);

  function automatic logic [KEEP_W-1:0] dw_keep(input logic [BEAT_DW-1:0] dw_mask);
    logic [KEEP_W-1:0] keep;
    for (int d = 0; d < BEAT_DW; d++) begin
      keep[4*d+:4] = {4{dw_mask[d]}};
    end
    return keep;
  endfunction

  // CONTAINMENT CONTROL
  // No TLP is granted in the event cycle and the next, so every source and every unit that marks
  // its queues on the event sees the same set of granted TLPs. A TLP granted before the event is
  // sent, unless this side failed by link, in which case the TLP on the port is cut and the chosen
  // one is discarded.
  logic event_d_r;
  logic fail_event;
  logic link_cut;
  logic grant_block;
  logic local_flush;
  logic posted_free;
  logic forwarded_free;

  assign fail_event = i_event && i_fail;
  assign link_cut = i_link_reset || (fail_event && i_fail_link);
  assign grant_block = i_event || event_d_r || i_func_reset || i_link_reset;
  assign local_flush = fail_event || i_func_reset || i_link_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_d_r <= 1'b0;
    end else begin
      event_d_r <= i_event;
    end
  end

  // STAGED SOURCES
  logic       [ SOURCES-1:0]               stage_valid;
  tlp_hdr_t                                stage_hdr       [SOURCES];
  logic       [ SOURCES-1:0]               stage_4dw;
  logic       [ BEATS_W-1:0]               stage_beats     [SOURCES];
  logic       [ BEAT_DW-1:0]               stage_last_dw   [SOURCES];
  logic       [INLINE_W-1:0]               stage_data      [SOURCES];
  logic                                    posted_retire;
  logic       [ SOURCES-1:0][LENGTH_W-1:0] need_dw;
  logic       [ SOURCES-1:0][LENGTH_W-1:0] need_dw_granted;
  logic       [ SOURCES-1:0]               grant;
  logic       [ SOURCES-1:0]               pop;
  logic       [ SOURCES-1:0]               advance;
  npt_issue_t                              read_issue;
  logic                                    posted_pld_pop;
  logic                                    posted_drop_retire;
  logic                                    posted_drop;
  logic                                    posted_advance;
  logic                                    posted_empty;
  logic                                    read_empty;
  logic                                    forwarded_empty;
  logic                                    forwarded_discard;
  logic                                    unused_completion_discard;
  logic                                    unused_completion_empty;
  logic                                    unused_message_discard;
  logic                                    unused_message_empty;
  logic                                    unused_msix_discard;
  logic                                    unused_msix_empty;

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
      .o_pld_pop        (posted_pld_pop),
      .o_retire         (posted_drop_retire),
      .o_drop           (posted_drop),
      .o_marker_valid   (o_marker_valid),
      .o_marker_dw      (o_marker_dw),
      .o_marker_dw_en   (o_marker_dw_en),
      .o_marker_data    (o_marker_data),
      .o_empty          (posted_empty),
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
      .i_pld_valid      (1'b0),
      .i_pld_free       (1'b0),
      .o_pld_discard    (unused_completion_discard),
      .o_empty          (unused_completion_empty),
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
      .i_pld_valid      (i_fcpl_pld_valid),
      .i_pld_free       (forwarded_free),
      .o_pld_discard    (forwarded_discard),
      .o_empty          (forwarded_empty),
      .o_stage_valid    (stage_valid[SRC_FORWARDED]),
      .o_stage_hdr      (stage_hdr[SRC_FORWARDED]),
      .o_stage_4dw      (stage_4dw[SRC_FORWARDED]),
      .o_stage_beats    (stage_beats[SRC_FORWARDED]),
      .o_stage_last_dw  (stage_last_dw[SRC_FORWARDED]),
      .o_stage_data     (stage_data[SRC_FORWARDED]),
      .o_need_dw        (need_dw[SRC_FORWARDED]),
      .o_need_dw_granted(need_dw_granted[SRC_FORWARDED])
  );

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
      .i_pld_valid      (1'b0),
      .i_pld_free       (1'b0),
      .o_pld_discard    (unused_message_discard),
      .o_empty          (unused_message_empty),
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
      .i_pld_valid      (1'b0),
      .i_pld_free       (1'b0),
      .o_pld_discard    (unused_msix_discard),
      .o_empty          (unused_msix_empty),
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
      .SOURCE_CLASS(SOURCE_CLASS)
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
      .o_ok             (credit_ok)
  );

  // REGISTERS
  // sel holds the TLP chosen next, act the TLP whose payload beats are being loaded, out the TX
  // beat. An inline TLP waits for no FIFO, because its payload rides along or because it has none.
  logic                    sel_valid_r;
  logic                    sel_valid_nxt;
  tlp_hdr_t                sel_hdr_r;
  tlp_hdr_t                sel_hdr_nxt;
  logic                    sel_4dw_r;
  logic                    sel_4dw_nxt;
  logic     [ BEATS_W-1:0] sel_beats_r;
  logic     [ BEATS_W-1:0] sel_beats_nxt;
  logic     [ BEAT_DW-1:0] sel_last_dw_r;
  logic     [ BEAT_DW-1:0] sel_last_dw_nxt;
  logic                    sel_inline_r;
  logic                    sel_inline_nxt;
  logic                    sel_fcpl_r;  // payload from the forwarded completion FIFO
  logic                    sel_fcpl_nxt;
  logic     [SOURCE_W-1:0] sel_source_r;
  logic     [SOURCE_W-1:0] sel_source_nxt;
  logic                    sel_retire_r;
  logic                    sel_retire_nxt;
  logic     [INLINE_W-1:0] sel_data_r;
  logic     [INLINE_W-1:0] sel_data_nxt;
  logic                    sel_discard_r;  // chosen before a link failure, never sent
  logic                    sel_discard_nxt;

  logic                    act_valid_r;
  logic                    act_valid_nxt;
  logic     [ BEATS_W-1:0] act_left_r;  // payload beats still to load
  logic     [ BEATS_W-1:0] act_left_nxt;
  logic                    act_inline_r;
  logic                    act_inline_nxt;
  logic                    act_fcpl_r;
  logic                    act_fcpl_nxt;
  logic     [ BEAT_DW-1:0] act_last_dw_r;
  logic     [ BEAT_DW-1:0] act_last_dw_nxt;
  logic     [INLINE_W-1:0] act_data_r;
  logic     [INLINE_W-1:0] act_data_nxt;
  logic                    act_discard_r;  // beats popped and thrown away
  logic                    act_discard_nxt;

  logic                    out_valid_r;
  logic                    out_valid_nxt;
  logic     [  DATA_W-1:0] out_data_r;
  logic     [  DATA_W-1:0] out_data_nxt;
  logic     [  KEEP_W-1:0] out_keep_r;
  logic     [  KEEP_W-1:0] out_keep_nxt;
  logic                    out_last_r;
  logic                    out_last_nxt;
  logic                    out_header_r;  // header beat, whose start is reported to its source
  logic                    out_header_nxt;
  logic     [SOURCE_W-1:0] out_source_r;
  logic     [SOURCE_W-1:0] out_source_nxt;
  logic                    out_retire_r;
  logic                    out_retire_nxt;

  logic     [SOURCE_W-1:0] last_grant_r;
  logic     [SOURCE_W-1:0] last_grant_nxt;

  // BEAT LOAD
  logic                    load;
  logic                    act_ready;
  logic                    sel_ready;
  logic                    payload_step;
  logic                    payload_load;
  logic                    header_load;
  logic                    discard_move;
  logic                    sel_free;
  logic                    rest_done;
  logic                    decide;

  assign load = !out_valid_r || i_tx_tready;
  assign act_ready = act_inline_r || (act_fcpl_r ? i_fcpl_pld_valid : i_pld_valid);
  assign sel_ready = sel_inline_r || (sel_fcpl_r ? i_fcpl_pld_valid : i_pld_valid);
  assign payload_step = act_valid_r && act_ready && (load || act_discard_r);
  assign payload_load = payload_step && !act_discard_r;
  assign header_load = load && !act_valid_r && sel_valid_r && sel_ready && !sel_discard_r &&
      !link_cut;
  assign discard_move = !act_valid_r && sel_valid_r && sel_discard_r;

  // The next TLP is decided once nothing is left to load of the current one after this cycle,
  // which is while its second-to-last beat is on the port, or every cycle for one-beat TLPs.
  assign sel_free = !sel_valid_r || header_load;
  assign rest_done = header_load ? (sel_beats_r == '0) :
                     payload_load ? (act_left_r == BEATS_W'(1)) : !act_valid_r;
  assign decide = sel_free && rest_done;

  // ROUND ROBIN
  // A read piece is offered only while the tag tracker shows a ready tag.
  logic [SOURCES-1:0] offer;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] request_after;
  logic [SOURCES-1:0] candidates;
  logic [SOURCES-1:0] pick;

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
  end

  // SELECTED TLP
  // The ready tag goes into a read header here, in the cycle the tag tracker records the issue.
  always_comb begin
    sel_valid_nxt   = sel_valid_r;
    sel_hdr_nxt     = sel_hdr_r;
    sel_4dw_nxt     = sel_4dw_r;
    sel_beats_nxt   = sel_beats_r;
    sel_last_dw_nxt = sel_last_dw_r;
    sel_inline_nxt  = sel_inline_r;
    sel_fcpl_nxt    = sel_fcpl_r;
    sel_source_nxt  = sel_source_r;
    sel_retire_nxt  = sel_retire_r;
    sel_data_nxt    = sel_data_r;
    sel_discard_nxt = sel_discard_r;
    last_grant_nxt  = last_grant_r;

    if (header_load || discard_move) begin
      sel_valid_nxt   = 1'b0;
      sel_discard_nxt = 1'b0;
    end

    if (fail_event && i_fail_link && sel_valid_r) begin
      sel_discard_nxt = 1'b1;
    end

    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        sel_valid_nxt   = 1'b1;
        sel_hdr_nxt     = stage_hdr[s];
        sel_4dw_nxt     = stage_4dw[s];
        sel_beats_nxt   = stage_beats[s];
        sel_last_dw_nxt = stage_last_dw[s];
        sel_inline_nxt  = !SOURCE_FIFO[s] || (stage_beats[s] == '0);
        sel_fcpl_nxt    = (s == SRC_FORWARDED);
        sel_source_nxt  = SOURCE_W'(s);
        sel_retire_nxt  = (s == SRC_POSTED) && posted_retire;
        sel_data_nxt    = stage_data[s];
        last_grant_nxt  = SOURCE_W'(s);
      end
    end

    if (grant[SRC_READ]) begin
      sel_hdr_nxt[1][15:8] = 8'(i_tag);
    end
  end

  // ACTIVE TLP AND TX BEAT
  always_comb begin
    act_valid_nxt   = act_valid_r;
    act_left_nxt    = act_left_r;
    act_inline_nxt  = act_inline_r;
    act_fcpl_nxt    = act_fcpl_r;
    act_last_dw_nxt = act_last_dw_r;
    act_data_nxt    = act_data_r;
    act_discard_nxt = act_discard_r;

    out_valid_nxt   = out_valid_r;
    out_data_nxt    = out_data_r;
    out_keep_nxt    = out_keep_r;
    out_last_nxt    = out_last_r;
    out_header_nxt  = out_header_r;
    out_source_nxt  = out_source_r;
    out_retire_nxt  = out_retire_r;

    if (payload_step) begin
      act_left_nxt  = act_left_r - 1'b1;
      act_valid_nxt = (act_left_r != BEATS_W'(1));
    end

    if (discard_move) begin
      act_valid_nxt   = (sel_beats_r != '0);
      act_left_nxt    = sel_beats_r;
      act_inline_nxt  = sel_inline_r;
      act_fcpl_nxt    = sel_fcpl_r;
      act_discard_nxt = 1'b1;
    end

    if (payload_load) begin
      out_valid_nxt = 1'b1;
      out_data_nxt = act_inline_r ? DATA_W'(act_data_r) : act_fcpl_r ? i_fcpl_pld_data : i_pld_data;
      out_keep_nxt = (act_left_r == BEATS_W'(1)) ? dw_keep(act_last_dw_r) : '1;
      out_last_nxt = (act_left_r == BEATS_W'(1));
      out_header_nxt = 1'b0;
    end else if (header_load) begin
      act_valid_nxt   = (sel_beats_r != '0);
      act_left_nxt    = sel_beats_r;
      act_inline_nxt  = sel_inline_r;
      act_fcpl_nxt    = sel_fcpl_r;
      act_last_dw_nxt = sel_last_dw_r;
      act_data_nxt    = sel_data_r;
      act_discard_nxt = 1'b0;

      out_valid_nxt   = 1'b1;
      out_data_nxt    = DATA_W'(sel_hdr_r);
      out_keep_nxt    = sel_4dw_r ? KEEP_HDR_4DW : KEEP_HDR_3DW;
      out_last_nxt    = (sel_beats_r == '0);
      out_header_nxt  = 1'b1;
      out_source_nxt  = sel_source_r;
      out_retire_nxt  = sel_retire_r;
    end else if (load) begin
      out_valid_nxt  = 1'b0;
      out_header_nxt = 1'b0;
    end

    // A link failure cuts the TLP on the port and throws away the rest of its payload
    if (link_cut) begin
      out_valid_nxt   = 1'b0;
      out_header_nxt  = 1'b0;
      act_discard_nxt = 1'b1;
    end

    if (!act_valid_nxt) begin
      act_discard_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r  <= 1'b0;
      sel_beats_r  <= '0;
      sel_inline_r <= 1'b0;
      sel_fcpl_r   <= 1'b0;
      act_valid_r  <= 1'b0;
      act_left_r   <= '0;
      act_inline_r <= 1'b0;
      act_fcpl_r   <= 1'b0;
      act_discard_r <= 1'b0;
      sel_discard_r <= 1'b0;
      out_valid_r  <= 1'b0;
      out_last_r   <= 1'b0;
      out_header_r <= 1'b0;
      out_source_r <= '0;
      out_retire_r <= 1'b0;
      last_grant_r <= '0;
    end else begin
      sel_valid_r  <= sel_valid_nxt;
      sel_beats_r  <= sel_beats_nxt;
      sel_inline_r <= sel_inline_nxt;
      sel_fcpl_r   <= sel_fcpl_nxt;
      act_valid_r  <= act_valid_nxt;
      act_left_r   <= act_left_nxt;
      act_inline_r <= act_inline_nxt;
      act_fcpl_r   <= act_fcpl_nxt;
      act_discard_r <= act_discard_nxt;
      sel_discard_r <= sel_discard_nxt;
      out_valid_r  <= out_valid_nxt;
      out_last_r   <= out_last_nxt;
      out_header_r <= out_header_nxt;
      out_source_r <= out_source_nxt;
      out_retire_r <= out_retire_nxt;
      last_grant_r <= last_grant_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_hdr_r     <= sel_hdr_nxt;
    sel_4dw_r     <= sel_4dw_nxt;
    sel_last_dw_r <= sel_last_dw_nxt;
    sel_source_r  <= sel_source_nxt;
    sel_retire_r  <= sel_retire_nxt;
    sel_data_r    <= sel_data_nxt;
    act_last_dw_r <= act_last_dw_nxt;
    act_data_r    <= act_data_nxt;
    out_data_r    <= out_data_nxt;
    out_keep_r    <= out_keep_nxt;
  end

  // STARTED HEADERS
  // Nothing leaves while the link is down or in hot reset. A posted write whose header is cut or
  // whose chosen TLP is discarded has not started, so it retires as a drop.
  logic tx_valid;
  logic started;
  logic started_retire;
  logic cut_retire;
  logic discard_retire;

  assign tx_valid         = out_valid_r && !i_link_reset;
  assign started          = tx_valid && i_tx_tready && out_header_r;
  assign started_retire   = started && (out_source_r == SOURCE_W'(SRC_POSTED)) && out_retire_r;
  assign cut_retire       = link_cut && out_valid_r && out_header_r && !started &&
      (out_source_r == SOURCE_W'(SRC_POSTED)) && out_retire_r;
  assign discard_retire   = discard_move && (sel_source_r == SOURCE_W'(SRC_POSTED)) && sel_retire_r;
  assign o_p_retire       = started_retire || cut_retire || discard_retire || posted_drop_retire;
  assign o_drop           = cut_retire || discard_retire || posted_drop;
  assign o_np_started     = started && (out_source_r == SOURCE_W'(SRC_READ));
  assign o_np_started_tag = out_data_r[TAG_LSB+:TAG_W];
  assign o_fcpl_started   = started && (out_source_r == SOURCE_W'(SRC_FORWARDED));
  assign o_msg_started    = started && (out_source_r == SOURCE_W'(SRC_MESSAGE));
  assign o_cpl_started    = started && (out_source_r == SOURCE_W'(SRC_COMPLETION));
  assign o_msix_started   = started && (out_source_r == SOURCE_W'(SRC_MSIX));

  // PAYLOAD OWNERSHIP
  // Beats of dropped entries are popped only once the TLPs chosen before them hold no FIFO beat.
  assign posted_free = !(sel_valid_r && (sel_source_r == SOURCE_W'(SRC_POSTED))) &&
      !(act_valid_r && !act_inline_r && !act_fcpl_r);
  assign forwarded_free = !(sel_valid_r && sel_fcpl_r && !sel_inline_r) &&
      !(act_valid_r && !act_inline_r && act_fcpl_r);

  // POPS AND ISSUE
  assign o_p_pop          = pop[SRC_POSTED];
  assign o_np_pop         = pop[SRC_READ];
  assign o_cpl_pop        = pop[SRC_COMPLETION];
  assign o_fcpl_pop       = pop[SRC_FORWARDED];
  assign o_msg_pop        = pop[SRC_MESSAGE];
  assign o_msix_pop       = pop[SRC_MSIX];
  assign o_pld_pop        = (payload_step && !act_inline_r && !act_fcpl_r) || posted_pld_pop;
  assign o_fcpl_pld_pop   = (payload_step && !act_inline_r && act_fcpl_r) || forwarded_discard;
  assign o_issue_valid    = grant[SRC_READ];
  assign o_issue          = read_issue;

  assign o_tx_tdata       = out_data_r;
  assign o_tx_tkeep       = out_keep_r;
  assign o_tx_tlast       = out_last_r;
  assign o_tx_tvalid      = tx_valid;

  // STALL TIMER AND IDLE
  logic waiting;
  logic sel_window;
  logic out_window;

  assign waiting = (stage_valid != '0) || sel_valid_r || (out_valid_r && out_header_r);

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

  assign sel_window = (sel_source_r == SOURCE_W'(SRC_POSTED)) ||
      (sel_source_r == SOURCE_W'(SRC_READ)) || (sel_source_r == SOURCE_W'(SRC_FORWARDED));
  assign out_window = (out_source_r == SOURCE_W'(SRC_POSTED)) ||
      (out_source_r == SOURCE_W'(SRC_READ)) || (out_source_r == SOURCE_W'(SRC_FORWARDED));
  assign o_idle = posted_empty && read_empty && forwarded_empty && posted_free && forwarded_free &&
      !(sel_valid_r && sel_window) && !(out_valid_r && out_header_r && out_window) &&
      !(act_valid_r && act_discard_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Beat count of the TLP on the port, rebuilt from its own header
  localparam int SVA_BEATS_W = $clog2(MAX_PAYLOAD_BEATS + 2);

  logic                       sva_in_tlp_r;
  logic     [SVA_BEATS_W-1:0] sva_left_r;
  logic     [SVA_BEATS_W-1:0] sva_payload_beats;
  logic     [SVA_BEATS_W-1:0] sva_header_beats;
  logic                       sva_has_data;
  logic                       sva_long_header;
  logic                       sva_last_expected;
  tlp_dw0_t                   sva_dw0;
  logic                       unused_sva_dw0;

  assign sva_dw0 = tlp_dw0_t'(o_tx_tdata[31:0]);
  assign unused_sva_dw0 = ^sva_dw0[28:10];
  assign sva_has_data = fmt_has_data(sva_dw0.fmt);
  assign sva_long_header = fmt_is_4dw(sva_dw0.fmt);
  assign sva_payload_beats = SVA_BEATS_W'(length_beats(sva_dw0.length));
  assign sva_header_beats = sva_has_data ? sva_payload_beats + SVA_BEATS_W'(1) : SVA_BEATS_W'(1);
  assign sva_last_expected = sva_in_tlp_r ? (sva_left_r == SVA_BEATS_W'(1)) :
                                            (sva_header_beats == SVA_BEATS_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_cut) begin
      sva_in_tlp_r <= 1'b0;
      sva_left_r   <= '0;
    end else if (o_tx_tvalid && i_tx_tready) begin
      sva_in_tlp_r <= !o_tx_tlast;
      sva_left_r   <= (sva_in_tlp_r ? sva_left_r : sva_header_beats) - SVA_BEATS_W'(1);
    end
  end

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

  // Only a link failure withdraws a beat or cuts a TLP
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready && !link_cut |=> i_link_reset || (o_tx_tvalid && $stable(
      {o_tx_tdata, o_tx_tkeep, o_tx_tlast}
  )));

  a_tlp_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && i_tx_tready && !o_tx_tlast && !link_cut |=> o_tx_tvalid || i_link_reset);

  a_tlast_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid |-> o_tx_tlast == sva_last_expected);

  a_header_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !sva_in_tlp_r |->
      o_tx_tkeep == (sva_long_header ? KEEP_HDR_4DW : KEEP_HDR_3DW));

  // Each started pulse names a header of its own source
  logic sva_posted_write;
  logic sva_read;
  logic sva_completion;

  assign sva_posted_write = sva_has_data && (sva_dw0.kind == TYPE_MEM);
  assign sva_read = !sva_has_data && (sva_dw0.kind == TYPE_MEM);
  assign sva_completion = (sva_dw0.kind == TYPE_CPL);

  a_started_on_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid |-> out_header_r == !sva_in_tlp_r);

  a_retire_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p_retire |-> sva_posted_write);

  a_np_started_is_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_started |-> sva_read && o_tx_tdata[TAG_LSB+TAG_W+:8-TAG_W] == '0);

  a_fcpl_started_is_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fcpl_started |-> sva_completion);

  a_msg_started_is_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg_started |-> sva_dw0.kind[4:3] == TYPE_MSG_HI);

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

  a_tag_in_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_valid |=> sel_hdr_r[1][15:8] == 8'($past(
      i_tag
  )));

  // Both FIFOs store a TLP whole before its header is visible, so a payload beat never waits
  a_payload_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && act_valid_r && !act_inline_r |-> act_ready);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);

  a_sel_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant != '0 |-> sel_free);

  a_act_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_valid_r == (act_left_r != '0));

  // Containment
  a_no_grant_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_block |-> grant == '0);

  a_nothing_sent_in_link_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_reset |-> !o_tx_tvalid && !header_load && !payload_load);

  a_cut_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_cut |=> !out_valid_r);

  a_discard_after_link_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sel_discard_r && sel_discard_nxt |-> fail_event && i_fail_link);

  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({started_retire, cut_retire, discard_retire, posted_drop_retire}));

  a_drop_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> o_p_retire);

  a_payload_fifo_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(posted_pld_pop && payload_step && !act_inline_r && !act_fcpl_r) &&
      !(forwarded_discard && payload_step && !act_inline_r && act_fcpl_r));

  a_marker_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_marker_valid |-> posted_free && !(out_valid_r && out_header_r &&
                                          out_source_r == SOURCE_W'(SRC_POSTED)));

  a_marker_no_retire_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_marker_valid |-> o_p_retire && !o_drop);

  a_local_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_event |=> !stage_valid[SRC_COMPLETION] && !stage_valid[SRC_MESSAGE] &&
      !stage_valid[SRC_MSIX] && !stage_valid[SRC_FORWARDED]);

  a_cpl_started_is_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_started |-> sva_completion);

  a_msix_started_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_started |-> sva_posted_write && sva_dw0.length == LENGTH_W'(1));

  a_msix_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msix_pop |-> i_msix_valid);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !stage_valid[SRC_POSTED] && !stage_valid[SRC_READ] &&
      !stage_valid[SRC_FORWARDED] && !o_pld_pop);
`endif

endmodule
