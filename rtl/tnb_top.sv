// Two-port non-transparent bridge top level.
module tnb_top
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter int          SEG_SHIFT_W0 = 20,
    parameter int          SEG_SHIFT_W1 = 36,
    parameter logic [15:0] VENDOR_ID    = 16'hFEDC,
    parameter logic [15:0] DEVICE_ID    = 16'h0B01,
    parameter int          P_HDR_DEPTH  = tnb_pkg::P_HDR_DEPTH,
    parameter int          NP_DEPTH     = tnb_pkg::NP_DEPTH,
    parameter int          CPL_DEPTH    = tnb_pkg::CPL_DEPTH,
    parameter int          ARRIVAL_W    = tnb_pkg::ARRIVAL_W,
    parameter int          TAGS         = tnb_pkg::TAGS,
    parameter int          TAG_W        = tnb_pkg::TAG_W,
    parameter int          SHORT_TAGS   = tnb_pkg::SHORT_TAGS
    // verilator lint_on VARHIDDEN
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // side A
    input  logic [   DATA_W-1:0] i_a_rx_tdata,
    input  logic [   KEEP_W-1:0] i_a_rx_tkeep,
    input  logic                 i_a_rx_tlast,
    input  logic                 i_a_rx_tvalid,
    output logic                 o_a_rx_tready,
    output logic [   DATA_W-1:0] o_a_tx_tdata,
    output logic [   KEEP_W-1:0] o_a_tx_tkeep,
    output logic                 o_a_tx_tlast,
    output logic                 o_a_tx_tvalid,
    input  logic                 i_a_tx_tready,
    output logic                 o_a_np_grant,
    input  logic [ FC_HDR_W-1:0] i_a_fc_ph_limit,
    input  logic [FC_DATA_W-1:0] i_a_fc_pd_limit,
    input  logic [ FC_HDR_W-1:0] i_a_fc_nph_limit,
    input  logic [FC_DATA_W-1:0] i_a_fc_npd_limit,
    input  logic [ FC_HDR_W-1:0] i_a_fc_cplh_limit,
    input  logic [FC_DATA_W-1:0] i_a_fc_cpld_limit,
    input  logic                 i_a_fc_ph_infinite,
    input  logic                 i_a_fc_pd_infinite,
    input  logic                 i_a_fc_nph_infinite,
    input  logic                 i_a_fc_npd_infinite,
    input  logic                 i_a_fc_cplh_infinite,
    input  logic                 i_a_fc_cpld_infinite,
    input  logic                 i_a_link_up,
    input  logic                 i_a_hot_reset,
    input  logic                 i_a_flr,
    // side B
    input  logic [   DATA_W-1:0] i_b_rx_tdata,
    input  logic [   KEEP_W-1:0] i_b_rx_tkeep,
    input  logic                 i_b_rx_tlast,
    input  logic                 i_b_rx_tvalid,
    output logic                 o_b_rx_tready,
    output logic [   DATA_W-1:0] o_b_tx_tdata,
    output logic [   KEEP_W-1:0] o_b_tx_tkeep,
    output logic                 o_b_tx_tlast,
    output logic                 o_b_tx_tvalid,
    input  logic                 i_b_tx_tready,
    output logic                 o_b_np_grant,
    input  logic [ FC_HDR_W-1:0] i_b_fc_ph_limit,
    input  logic [FC_DATA_W-1:0] i_b_fc_pd_limit,
    input  logic [ FC_HDR_W-1:0] i_b_fc_nph_limit,
    input  logic [FC_DATA_W-1:0] i_b_fc_npd_limit,
    input  logic [ FC_HDR_W-1:0] i_b_fc_cplh_limit,
    input  logic [FC_DATA_W-1:0] i_b_fc_cpld_limit,
    input  logic                 i_b_fc_ph_infinite,
    input  logic                 i_b_fc_pd_infinite,
    input  logic                 i_b_fc_nph_infinite,
    input  logic                 i_b_fc_npd_infinite,
    input  logic                 i_b_fc_cplh_infinite,
    input  logic                 i_b_fc_cpld_infinite,
    input  logic                 i_b_link_up,
    input  logic                 i_b_hot_reset,
    input  logic                 i_b_flr
);

  // SIZE RULES
  // rx grants reads against the package NP queue depth, and the tag buses and descriptors
  // between the units keep the package tag width.
  if (CPL_DEPTH != TAGS || SHORT_TAGS > TAGS || TAGS > 2 ** TAG_W) begin : g_bad_tags
    $error("tnb_top: CPL_DEPTH must equal TAGS, within TAG_W bits and at least SHORT_TAGS");
  end

  if (NP_DEPTH != tnb_pkg::NP_DEPTH || TAG_W > tnb_pkg::TAG_W) begin : g_bad_fixed
    $error("tnb_top: NP_DEPTH must be the package value, and TAG_W at most the package value");
  end

  // CONFIGURATION STATE
  cfg_state_t a_cfg_state;
  cfg_state_t b_cfg_state;

  // RX TO XLAT
  logic a_lookup_valid;
  logic a_lookup_window;
  logic [SEG_IDX_W-1:0] a_lookup_index;
  logic [15:0] a_lookup_rid;
  logic a_table_valid;
  logic a_table_write;
  logic [BAR0_DW_W-1:0] a_table_dw;
  logic [1:0] a_table_dw_en;
  logic [63:0] a_table_data;
  logic a_seg_valid;
  logic [SEG_BASE_W-1:0] a_seg_base;
  logic a_rid_ok;
  logic [1:0] a_table_hit;
  logic [63:0] a_table_rdata;

  logic b_lookup_valid;
  logic b_lookup_window;
  logic [SEG_IDX_W-1:0] b_lookup_index;
  logic [15:0] b_lookup_rid;
  logic b_table_valid;
  logic b_table_write;
  logic [BAR0_DW_W-1:0] b_table_dw;
  logic [1:0] b_table_dw_en;
  logic [63:0] b_table_data;
  logic b_seg_valid;
  logic [SEG_BASE_W-1:0] b_seg_base;
  logic b_rid_ok;
  logic [1:0] b_table_hit;
  logic [63:0] b_table_rdata;

  // A TO B
  logic ab_p_hdr_valid;
  p_desc_t ab_p_hdr;
  logic ab_pld_in_valid;
  logic [DATA_W-1:0] ab_pld_in_data;
  logic ab_pld_commit;
  logic ab_pld_abort;
  logic [5:0] ab_p_hdr_free;
  logic [7:0] ab_pld_free;
  logic ab_p_drop;
  logic ab_np_in_valid;
  np_desc_t ab_np_in_desc;
  logic ab_np_release;

  logic ab_p_valid;
  p_desc_t ab_p_desc;
  logic ab_p_pop;
  logic ab_pld_out_valid;
  logic [DATA_W-1:0] ab_pld_out_data;
  logic ab_pld_pop;
  logic ab_pld_trim;
  logic [P_PLD_PTR_W:0] ab_pld_owed;
  logic ab_p_retire;
  logic ab_np_valid;
  np_desc_t ab_np_desc;
  logic ab_np_pop;
  logic ab_cpld_valid;
  cpl_desc_t ab_cpld_desc;
  logic ab_cpld_pop;

  // tag tracker AB: pieces on TX B, completions from RX B, answers on TX A
  logic ab_tag_ready;
  logic [tnb_pkg::TAG_W-1:0] ab_tag;
  logic ab_issue_valid;
  npt_issue_t ab_issue;
  logic ab_np_started;
  logic [tnb_pkg::TAG_W-1:0] ab_np_started_tag;
  logic ab_np_abandon;
  logic ab_unexp_valid;
  tlp_hdr_t ab_unexp_hdr;
  logic ab_desc_valid;
  cpl_desc_t ab_desc;
  logic ab_fcpl_valid;
  tlp_hdr_t ab_fcpl_hdr;
  logic [BEATS_W-1:0] ab_fcpl_beats;
  logic [BEAT_DW-1:0] ab_fcpl_last_dw;
  logic ab_fcpl_pop;
  logic ab_fcpl_pld_valid;
  logic [DATA_W-1:0] ab_fcpl_pld_data;
  logic ab_fcpl_pld_pop;
  logic ab_fcpl_started;
  logic ab_fcpl_chosen;
  logic ab_fcpl_recall;
  logic ab_fcpl_flush;
  logic ab_cost_release_valid;
  logic [COST_W-1:0] ab_cost_release;

  // B TO A
  logic ba_p_hdr_valid;
  p_desc_t ba_p_hdr;
  logic ba_pld_in_valid;
  logic [DATA_W-1:0] ba_pld_in_data;
  logic ba_pld_commit;
  logic ba_pld_abort;
  logic [5:0] ba_p_hdr_free;
  logic [7:0] ba_pld_free;
  logic ba_p_drop;
  logic ba_np_in_valid;
  np_desc_t ba_np_in_desc;
  logic ba_np_release;

  logic ba_p_valid;
  p_desc_t ba_p_desc;
  logic ba_p_pop;
  logic ba_pld_out_valid;
  logic [DATA_W-1:0] ba_pld_out_data;
  logic ba_pld_pop;
  logic ba_pld_trim;
  logic [P_PLD_PTR_W:0] ba_pld_owed;
  logic ba_p_retire;
  logic ba_np_valid;
  np_desc_t ba_np_desc;
  logic ba_np_pop;
  logic ba_cpld_valid;
  cpl_desc_t ba_cpld_desc;
  logic ba_cpld_pop;

  // tag tracker BA: pieces on TX A, completions from RX A, answers on TX B
  logic ba_tag_ready;
  logic [tnb_pkg::TAG_W-1:0] ba_tag;
  logic ba_issue_valid;
  npt_issue_t ba_issue;
  logic ba_np_started;
  logic [tnb_pkg::TAG_W-1:0] ba_np_started_tag;
  logic ba_np_abandon;
  logic ba_unexp_valid;
  tlp_hdr_t ba_unexp_hdr;
  logic ba_desc_valid;
  cpl_desc_t ba_desc;
  logic ba_fcpl_valid;
  tlp_hdr_t ba_fcpl_hdr;
  logic [BEATS_W-1:0] ba_fcpl_beats;
  logic [BEAT_DW-1:0] ba_fcpl_last_dw;
  logic ba_fcpl_pop;
  logic ba_fcpl_pld_valid;
  logic [DATA_W-1:0] ba_fcpl_pld_data;
  logic ba_fcpl_pld_pop;
  logic ba_fcpl_started;
  logic ba_fcpl_chosen;
  logic ba_fcpl_recall;
  logic ba_fcpl_flush;
  logic ba_cost_release_valid;
  logic [COST_W-1:0] ba_cost_release;

  // SIDE A LOCAL
  logic a_loc_valid;
  loc_req_t a_loc_req;
  logic a_loc_kept;
  logic a_loc_release;
  logic a_cpl_valid;
  loc_tlp_t a_cpl_tlp;
  logic a_cpl_pop;
  logic a_msg_valid;
  loc_tlp_t a_msg_tlp;
  logic a_msg_pop;
  logic a_msg_chosen;
  logic a_msg_started;
  logic [TIMEOUT_US_W-1:0] a_timeout_us;
  logic a_all_ones;

  // completions received on RX A
  logic a_rxcpl_valid;
  tlp_hdr_t a_rxcpl_hdr;
  logic [tnb_pkg::ARRIVAL_W-1:0] a_rxcpl_stamp;
  logic a_rxcpl_beat_valid;
  logic [DATA_W-1:0] a_rxcpl_beat_data;
  logic a_rxcpl_beat_last;
  logic a_rxcpl_abort;

  // SIDE B LOCAL
  logic b_loc_valid;
  loc_req_t b_loc_req;
  logic b_loc_kept;
  logic b_loc_release;
  logic b_cpl_valid;
  loc_tlp_t b_cpl_tlp;
  logic b_cpl_pop;
  logic b_msg_valid;
  loc_tlp_t b_msg_tlp;
  logic b_msg_pop;
  logic b_msg_chosen;
  logic b_msg_started;
  logic [TIMEOUT_US_W-1:0] b_timeout_us;
  logic b_all_ones;

  // completions received on RX B
  logic b_rxcpl_valid;
  tlp_hdr_t b_rxcpl_hdr;
  logic [tnb_pkg::ARRIVAL_W-1:0] b_rxcpl_stamp;
  logic b_rxcpl_beat_valid;
  logic [DATA_W-1:0] b_rxcpl_beat_data;
  logic b_rxcpl_beat_last;
  logic b_rxcpl_abort;

  // CONTAINMENT
  logic a_func_reset;
  logic b_func_reset;
  logic a_link_reset;
  logic b_link_reset;
  logic cont_event;
  logic cont_event_early;
  logic [1:0] cont_fail;  // bit 0 side A
  logic [1:0] cont_fail_link;
  logic [1:0] cont_fail_stall;
  logic cont_epoch;
  logic cont_contained;
  logic a_irq;
  logic b_irq;
  logic us_tick;
  logic [31:0] cont_status;
  logic [31:0] cont_cause;
  tlp_hdr_t cont_hdr;
  logic [31:0] cont_dropped;
  logic a_init_flr;
  logic b_init_flr;
  logic a_stall;
  logic b_stall;
  logic a_arm;
  logic b_arm;
  logic a_cause_clear;
  logic b_cause_clear;
  logic a_dropped_clear;
  logic b_dropped_clear;
  logic a_drop_rx;
  logic b_drop_rx;
  logic a_drop_egr;
  logic b_drop_egr;
  logic a_cont_hdr_valid;
  tlp_hdr_t a_cont_hdr;
  logic b_cont_hdr_valid;
  tlp_hdr_t b_cont_hdr;
  logic [STALL_US_W-1:0] a_stall_timeout_us;
  logic [STALL_US_W-1:0] b_stall_timeout_us;
  logic a_rx_idle;
  logic b_rx_idle;
  logic ab_ord_idle;
  logic ba_ord_idle;
  logic ab_npt_idle;
  logic ba_npt_idle;
  logic ab_far_pending;  // pieces of host A's reads outstanding on side B
  logic ba_far_pending;
  logic a_egr_idle;
  logic b_egr_idle;
  logic idle;

  // answer-only reads, ord to npt
  logic ab_ans_valid;
  np_desc_t ab_ans_desc;
  logic ab_ans_pop;
  logic ba_ans_valid;
  np_desc_t ba_ans_desc;
  logic ba_ans_pop;
  logic a_np_head_issued;  // egr A, NP head of ord BA
  logic b_np_head_issued;
  logic a_cpl_chosen;
  logic b_cpl_chosen;
  logic a_cpl_started;
  logic b_cpl_started;

  // MESSAGES
  logic [1:0] a_reg_write_en;
  logic [BAR0_DW_W-1:0] a_reg_dw;
  logic [63:0] a_reg_wdata;
  logic [BAR0_DW_W-1:0] a_reg_read_dw;
  logic [63:0] a_reg_rdata;
  logic a_marker_valid;
  logic [BAR0_DW_W-1:0] a_marker_dw;
  logic [1:0] a_marker_dw_en;
  logic [63:0] a_marker_data;
  logic a_msix_valid;
  loc_tlp_t a_msix_tlp;
  logic a_msix_pop;
  logic a_msix_started;
  logic [1:0] b_reg_write_en;
  logic [BAR0_DW_W-1:0] b_reg_dw;
  logic [63:0] b_reg_wdata;
  logic [BAR0_DW_W-1:0] b_reg_read_dw;
  logic [63:0] b_reg_rdata;
  logic b_marker_valid;
  logic [BAR0_DW_W-1:0] b_marker_dw;
  logic [1:0] b_marker_dw_en;
  logic [63:0] b_marker_data;
  logic b_msix_valid;
  loc_tlp_t b_msix_tlp;
  logic b_msix_pop;
  logic b_msix_started;

  // PORT HANDSHAKES IN RESET
  // The unit registers clear only at the first clock edge of the reset, and the
  // link-state inputs reach the units through the registers of tnb_cont, so the port
  // handshakes are gated with the raw resets to keep any transfer from being taken in
  // those cycles. The gated valid and ready also go into the units, so a beat is never
  // counted on one side of the port only. TX ready moves only the register slice at the
  // egress output, and the egress decides on the slice's registered space.
  logic a_rx_tready;
  logic a_np_grant;
  logic a_tx_tvalid;
  logic b_rx_tready;
  logic b_np_grant;
  logic b_tx_tvalid;
  logic a_port_live;  // no function reset at the port
  logic b_port_live;
  logic a_tx_live;  // link up and not in hot reset
  logic b_tx_live;
  logic a_rx_tvalid;
  logic b_rx_tvalid;
  logic a_tx_tready;
  logic b_tx_tready;

  assign a_port_live = i_rst_n && i_a_link_up && !i_a_hot_reset && !i_a_flr && !a_func_reset;
  assign b_port_live = i_rst_n && i_b_link_up && !i_b_hot_reset && !i_b_flr && !b_func_reset;
  assign a_tx_live = i_rst_n && i_a_link_up && !i_a_hot_reset && !a_link_reset;
  assign b_tx_live = i_rst_n && i_b_link_up && !i_b_hot_reset && !b_link_reset;

  assign o_a_rx_tready = a_rx_tready && a_port_live;
  assign o_a_np_grant = a_np_grant && a_port_live;
  assign o_a_tx_tvalid = a_tx_tvalid && a_tx_live;
  assign o_b_rx_tready = b_rx_tready && b_port_live;
  assign o_b_np_grant = b_np_grant && b_port_live;
  assign o_b_tx_tvalid = b_tx_tvalid && b_tx_live;
  assign a_rx_tvalid = i_a_rx_tvalid && a_port_live;
  assign b_rx_tvalid = i_b_rx_tvalid && b_port_live;
  assign a_tx_tready = i_a_tx_tready && a_tx_live;
  assign b_tx_tready = i_b_tx_tready && b_tx_live;

  assign idle = a_rx_idle && b_rx_idle && ab_ord_idle && ba_ord_idle && ab_npt_idle
      && ba_npt_idle && a_egr_idle && b_egr_idle;

  // SIDE A RECEIVE
  tnb_rx #(
      .SIDE        (SIDE_A),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1)
  ) u_rx_a (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rx_tdata          (i_a_rx_tdata),
      .i_rx_tkeep          (i_a_rx_tkeep),
      .i_rx_tlast          (i_a_rx_tlast),
      .i_rx_tvalid         (a_rx_tvalid),
      .o_rx_tready         (a_rx_tready),
      .o_np_grant          (a_np_grant),
      .i_cfg_state         (a_cfg_state),
      .i_all_ones          (a_all_ones),
      .i_far_master_enable (b_cfg_state.master_enable),
      .o_lookup_valid      (a_lookup_valid),
      .o_lookup_window     (a_lookup_window),
      .o_lookup_index      (a_lookup_index),
      .o_lookup_rid        (a_lookup_rid),
      .o_table_valid       (a_table_valid),
      .o_table_write       (a_table_write),
      .o_table_dw          (a_table_dw),
      .o_table_dw_en       (a_table_dw_en),
      .o_table_data        (a_table_data),
      .i_seg_valid         (a_seg_valid),
      .i_seg_base          (a_seg_base),
      .i_rid_ok            (a_rid_ok),
      .i_table_hit         (a_table_hit),
      .i_table_rdata       (a_table_rdata),
      .o_p_hdr_valid       (ab_p_hdr_valid),
      .o_p_hdr             (ab_p_hdr),
      .o_pld_valid         (ab_pld_in_valid),
      .o_pld_data          (ab_pld_in_data),
      .o_pld_commit        (ab_pld_commit),
      .o_pld_abort         (ab_pld_abort),
      .i_p_hdr_free        (ab_p_hdr_free),
      .i_pld_free          (ab_pld_free),
      .o_p_drop            (ab_p_drop),
      .o_np_valid          (ab_np_in_valid),
      .o_np_desc           (ab_np_in_desc),
      .i_np_release        (ab_np_release),
      .i_cost_release_valid(ab_cost_release_valid),
      .i_cost_release      (ab_cost_release),
      .o_cpl_valid         (a_rxcpl_valid),
      .o_cpl_hdr           (a_rxcpl_hdr),
      .o_cpl_stamp         (a_rxcpl_stamp),
      .o_cpl_beat_valid    (a_rxcpl_beat_valid),
      .o_cpl_beat_data     (a_rxcpl_beat_data),
      .o_cpl_beat_last     (a_rxcpl_beat_last),
      .o_cpl_abort         (a_rxcpl_abort),
      .o_loc_valid         (a_loc_valid),
      .o_loc_req           (a_loc_req),
      .o_loc_kept          (a_loc_kept),
      .i_loc_release       (a_loc_release),
      .i_func_reset        (a_func_reset),
      .i_link_reset        (a_link_reset),
      .i_init_flr          (a_init_flr),
      .i_fail              (cont_fail[0]),
      .i_fail_stall        (cont_fail_stall[0]),
      .i_contained         (cont_contained),
      .i_epoch             (cont_epoch),
      .o_drop              (a_drop_rx),
      .o_cont_hdr_valid    (a_cont_hdr_valid),
      .o_cont_hdr          (a_cont_hdr),
      .o_idle              (a_rx_idle)
  );

  tnb_xlat u_xlat_a (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_reset   (a_func_reset),
      .i_lookup_valid (a_lookup_valid),
      .i_lookup_window(a_lookup_window),
      .i_lookup_index (a_lookup_index),
      .i_lookup_rid   (a_lookup_rid),
      .i_table_valid  (a_table_valid),
      .i_table_write  (a_table_write),
      .i_table_dw     (a_table_dw),
      .i_table_dw_en  (a_table_dw_en),
      .i_table_data   (a_table_data),
      .o_seg_valid    (a_seg_valid),
      .o_seg_base     (a_seg_base),
      .o_rid_ok       (a_rid_ok),
      .o_table_hit    (a_table_hit),
      .o_table_rdata  (a_table_rdata)
  );

  // SIDE B RECEIVE
  tnb_rx #(
      .SIDE        (SIDE_B),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1)
  ) u_rx_b (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rx_tdata          (i_b_rx_tdata),
      .i_rx_tkeep          (i_b_rx_tkeep),
      .i_rx_tlast          (i_b_rx_tlast),
      .i_rx_tvalid         (b_rx_tvalid),
      .o_rx_tready         (b_rx_tready),
      .o_np_grant          (b_np_grant),
      .i_cfg_state         (b_cfg_state),
      .i_all_ones          (b_all_ones),
      .i_far_master_enable (a_cfg_state.master_enable),
      .o_lookup_valid      (b_lookup_valid),
      .o_lookup_window     (b_lookup_window),
      .o_lookup_index      (b_lookup_index),
      .o_lookup_rid        (b_lookup_rid),
      .o_table_valid       (b_table_valid),
      .o_table_write       (b_table_write),
      .o_table_dw          (b_table_dw),
      .o_table_dw_en       (b_table_dw_en),
      .o_table_data        (b_table_data),
      .i_seg_valid         (b_seg_valid),
      .i_seg_base          (b_seg_base),
      .i_rid_ok            (b_rid_ok),
      .i_table_hit         (b_table_hit),
      .i_table_rdata       (b_table_rdata),
      .o_p_hdr_valid       (ba_p_hdr_valid),
      .o_p_hdr             (ba_p_hdr),
      .o_pld_valid         (ba_pld_in_valid),
      .o_pld_data          (ba_pld_in_data),
      .o_pld_commit        (ba_pld_commit),
      .o_pld_abort         (ba_pld_abort),
      .i_p_hdr_free        (ba_p_hdr_free),
      .i_pld_free          (ba_pld_free),
      .o_p_drop            (ba_p_drop),
      .o_np_valid          (ba_np_in_valid),
      .o_np_desc           (ba_np_in_desc),
      .i_np_release        (ba_np_release),
      .i_cost_release_valid(ba_cost_release_valid),
      .i_cost_release      (ba_cost_release),
      .o_cpl_valid         (b_rxcpl_valid),
      .o_cpl_hdr           (b_rxcpl_hdr),
      .o_cpl_stamp         (b_rxcpl_stamp),
      .o_cpl_beat_valid    (b_rxcpl_beat_valid),
      .o_cpl_beat_data     (b_rxcpl_beat_data),
      .o_cpl_beat_last     (b_rxcpl_beat_last),
      .o_cpl_abort         (b_rxcpl_abort),
      .o_loc_valid         (b_loc_valid),
      .o_loc_req           (b_loc_req),
      .o_loc_kept          (b_loc_kept),
      .i_loc_release       (b_loc_release),
      .i_func_reset        (b_func_reset),
      .i_link_reset        (b_link_reset),
      .i_init_flr          (b_init_flr),
      .i_fail              (cont_fail[1]),
      .i_fail_stall        (cont_fail_stall[1]),
      .i_contained         (cont_contained),
      .i_epoch             (cont_epoch),
      .o_drop              (b_drop_rx),
      .o_cont_hdr_valid    (b_cont_hdr_valid),
      .o_cont_hdr          (b_cont_hdr),
      .o_idle              (b_rx_idle)
  );

  tnb_xlat u_xlat_b (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_reset   (b_func_reset),
      .i_lookup_valid (b_lookup_valid),
      .i_lookup_window(b_lookup_window),
      .i_lookup_index (b_lookup_index),
      .i_lookup_rid   (b_lookup_rid),
      .i_table_valid  (b_table_valid),
      .i_table_write  (b_table_write),
      .i_table_dw     (b_table_dw),
      .i_table_dw_en  (b_table_dw_en),
      .i_table_data   (b_table_data),
      .o_seg_valid    (b_seg_valid),
      .o_seg_base     (b_seg_base),
      .o_rid_ok       (b_rid_ok),
      .o_table_hit    (b_table_hit),
      .o_table_rdata  (b_table_rdata)
  );

  // ORDERING A TO B
  tnb_ord #(
      .P_HDR_DEPTH(P_HDR_DEPTH),
      .NP_DEPTH   (NP_DEPTH),
      .CPL_DEPTH  (CPL_DEPTH),
      .ARRIVAL_W  (ARRIVAL_W)
  ) u_ord_ab (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_p_hdr_valid   (ab_p_hdr_valid),
      .i_p_hdr         (ab_p_hdr),
      .i_pld_valid     (ab_pld_in_valid),
      .i_pld_data      (ab_pld_in_data),
      .i_pld_commit    (ab_pld_commit),
      .i_pld_abort     (ab_pld_abort),
      .o_p_hdr_free    (ab_p_hdr_free),
      .o_pld_free      (ab_pld_free),
      .o_p_valid       (ab_p_valid),
      .o_p_desc        (ab_p_desc),
      .i_p_pop         (ab_p_pop),
      .o_pld_valid     (ab_pld_out_valid),
      .o_pld_data      (ab_pld_out_data),
      .i_pld_pop       (ab_pld_pop),
      .i_pld_trim      (ab_pld_trim),
      .i_pld_owed      (ab_pld_owed),
      .i_p_drop        (ab_p_drop),
      .i_p_retire      (ab_p_retire),
      .i_np_valid      (ab_np_in_valid),
      .i_np_desc       (ab_np_in_desc),
      .o_np_valid      (ab_np_valid),
      .o_np_desc       (ab_np_desc),
      .i_np_pop        (ab_np_pop),
      .o_np_release    (ab_np_release),
      .i_cpld_valid    (ba_desc_valid),
      .i_cpld_desc     (ba_desc),
      .o_cpld_valid    (ab_cpld_valid),
      .o_cpld_desc     (ab_cpld_desc),
      .i_cpld_pop      (ab_cpld_pop),
      .i_event         (cont_event),
      .i_src_fail      (cont_fail[0]),
      .i_dst_fail      (cont_fail[1]),
      .i_np_head_issued(b_np_head_issued),
      .o_ans_valid     (ab_ans_valid),
      .o_ans_desc      (ab_ans_desc),
      .i_ans_pop       (ab_ans_pop),
      .o_idle          (ab_ord_idle)
  );

  // ORDERING B TO A
  tnb_ord #(
      .P_HDR_DEPTH(P_HDR_DEPTH),
      .NP_DEPTH   (NP_DEPTH),
      .CPL_DEPTH  (CPL_DEPTH),
      .ARRIVAL_W  (ARRIVAL_W)
  ) u_ord_ba (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_p_hdr_valid   (ba_p_hdr_valid),
      .i_p_hdr         (ba_p_hdr),
      .i_pld_valid     (ba_pld_in_valid),
      .i_pld_data      (ba_pld_in_data),
      .i_pld_commit    (ba_pld_commit),
      .i_pld_abort     (ba_pld_abort),
      .o_p_hdr_free    (ba_p_hdr_free),
      .o_pld_free      (ba_pld_free),
      .o_p_valid       (ba_p_valid),
      .o_p_desc        (ba_p_desc),
      .i_p_pop         (ba_p_pop),
      .o_pld_valid     (ba_pld_out_valid),
      .o_pld_data      (ba_pld_out_data),
      .i_pld_pop       (ba_pld_pop),
      .i_pld_trim      (ba_pld_trim),
      .i_pld_owed      (ba_pld_owed),
      .i_p_drop        (ba_p_drop),
      .i_p_retire      (ba_p_retire),
      .i_np_valid      (ba_np_in_valid),
      .i_np_desc       (ba_np_in_desc),
      .o_np_valid      (ba_np_valid),
      .o_np_desc       (ba_np_desc),
      .i_np_pop        (ba_np_pop),
      .o_np_release    (ba_np_release),
      .i_cpld_valid    (ab_desc_valid),
      .i_cpld_desc     (ab_desc),
      .o_cpld_valid    (ba_cpld_valid),
      .o_cpld_desc     (ba_cpld_desc),
      .i_cpld_pop      (ba_cpld_pop),
      .i_event         (cont_event),
      .i_src_fail      (cont_fail[1]),
      .i_dst_fail      (cont_fail[0]),
      .i_np_head_issued(a_np_head_issued),
      .o_ans_valid     (ba_ans_valid),
      .o_ans_desc      (ba_ans_desc),
      .i_ans_pop       (ba_ans_pop),
      .o_idle          (ba_ord_idle)
  );

  // TAG TRACKER A TO B
  tnb_npt #(
      .TAGS      (TAGS),
      .TAG_W     (TAG_W),
      .SHORT_TAGS(SHORT_TAGS)
  ) u_npt_ab (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_near_cfg          (a_cfg_state),
      .i_far_cfg           (b_cfg_state),
      .i_timeout_us        (a_timeout_us),
      .i_all_ones          (a_all_ones),
      .o_tag_ready         (ab_tag_ready),
      .o_tag               (ab_tag),
      .i_issue_valid       (ab_issue_valid),
      .i_issue             (ab_issue),
      .i_np_started        (ab_np_started),
      .i_np_started_tag    (ab_np_started_tag),
      .o_np_abandon        (ab_np_abandon),
      .i_cpl_valid         (b_rxcpl_valid),
      .i_cpl_hdr           (b_rxcpl_hdr),
      .i_cpl_stamp         (b_rxcpl_stamp),
      .i_cpl_beat_valid    (b_rxcpl_beat_valid),
      .i_cpl_beat_data     (b_rxcpl_beat_data),
      .i_cpl_beat_last     (b_rxcpl_beat_last),
      .i_cpl_abort         (b_rxcpl_abort),
      .o_unexp_valid       (ab_unexp_valid),
      .o_unexp_hdr         (ab_unexp_hdr),
      .o_desc_valid        (ab_desc_valid),
      .o_desc              (ab_desc),
      .i_head_valid        (ba_cpld_valid),
      .i_head              (ba_cpld_desc),
      .o_head_pop          (ba_cpld_pop),
      .o_fcpl_valid        (ab_fcpl_valid),
      .o_fcpl_hdr          (ab_fcpl_hdr),
      .o_fcpl_beats        (ab_fcpl_beats),
      .o_fcpl_last_dw      (ab_fcpl_last_dw),
      .i_fcpl_pop          (ab_fcpl_pop),
      .o_fcpl_pld_valid    (ab_fcpl_pld_valid),
      .o_fcpl_pld_data     (ab_fcpl_pld_data),
      .i_fcpl_pld_pop      (ab_fcpl_pld_pop),
      .i_fcpl_chosen       (ab_fcpl_chosen),
      .i_fcpl_started      (ab_fcpl_started),
      .o_fcpl_recall       (ab_fcpl_recall),
      .i_fcpl_flush        (ab_fcpl_flush),
      .o_cost_release_valid(ab_cost_release_valid),
      .o_cost_release      (ab_cost_release),
      .i_event             (cont_event),
      .i_near_fail         (cont_fail[0]),
      .i_far_fail          (cont_fail[1]),
      .i_near_link         (cont_fail_link[0]),
      .i_far_link          (cont_fail_link[1]),
      .i_ans_valid         (ab_ans_valid),
      .i_ans_desc          (ab_ans_desc),
      .o_ans_pop           (ab_ans_pop),
      .o_far_pending       (ab_far_pending),
      .o_idle              (ab_npt_idle)
  );

  // TAG TRACKER B TO A
  tnb_npt #(
      .TAGS      (TAGS),
      .TAG_W     (TAG_W),
      .SHORT_TAGS(SHORT_TAGS)
  ) u_npt_ba (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_near_cfg          (b_cfg_state),
      .i_far_cfg           (a_cfg_state),
      .i_timeout_us        (b_timeout_us),
      .i_all_ones          (b_all_ones),
      .o_tag_ready         (ba_tag_ready),
      .o_tag               (ba_tag),
      .i_issue_valid       (ba_issue_valid),
      .i_issue             (ba_issue),
      .i_np_started        (ba_np_started),
      .i_np_started_tag    (ba_np_started_tag),
      .o_np_abandon        (ba_np_abandon),
      .i_cpl_valid         (a_rxcpl_valid),
      .i_cpl_hdr           (a_rxcpl_hdr),
      .i_cpl_stamp         (a_rxcpl_stamp),
      .i_cpl_beat_valid    (a_rxcpl_beat_valid),
      .i_cpl_beat_data     (a_rxcpl_beat_data),
      .i_cpl_beat_last     (a_rxcpl_beat_last),
      .i_cpl_abort         (a_rxcpl_abort),
      .o_unexp_valid       (ba_unexp_valid),
      .o_unexp_hdr         (ba_unexp_hdr),
      .o_desc_valid        (ba_desc_valid),
      .o_desc              (ba_desc),
      .i_head_valid        (ab_cpld_valid),
      .i_head              (ab_cpld_desc),
      .o_head_pop          (ab_cpld_pop),
      .o_fcpl_valid        (ba_fcpl_valid),
      .o_fcpl_hdr          (ba_fcpl_hdr),
      .o_fcpl_beats        (ba_fcpl_beats),
      .o_fcpl_last_dw      (ba_fcpl_last_dw),
      .i_fcpl_pop          (ba_fcpl_pop),
      .o_fcpl_pld_valid    (ba_fcpl_pld_valid),
      .o_fcpl_pld_data     (ba_fcpl_pld_data),
      .i_fcpl_pld_pop      (ba_fcpl_pld_pop),
      .i_fcpl_chosen       (ba_fcpl_chosen),
      .i_fcpl_started      (ba_fcpl_started),
      .o_fcpl_recall       (ba_fcpl_recall),
      .i_fcpl_flush        (ba_fcpl_flush),
      .o_cost_release_valid(ba_cost_release_valid),
      .o_cost_release      (ba_cost_release),
      .i_event             (cont_event),
      .i_near_fail         (cont_fail[1]),
      .i_far_fail          (cont_fail[0]),
      .i_near_link         (cont_fail_link[1]),
      .i_far_link          (cont_fail_link[0]),
      .i_ans_valid         (ba_ans_valid),
      .i_ans_desc          (ba_ans_desc),
      .o_ans_pop           (ba_ans_pop),
      .o_far_pending       (ba_far_pending),
      .o_idle              (ba_npt_idle)
  );

  // CONFIGURATION AND REGISTERS
  tnb_cfg #(
      .SIDE        (SIDE_A),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1),
      .VENDOR_ID   (VENDOR_ID),
      .DEVICE_ID   (DEVICE_ID)
  ) u_cfg_a (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_loc_valid       (a_loc_valid),
      .i_loc_req         (a_loc_req),
      .i_loc_kept        (a_loc_kept),
      .o_loc_release     (a_loc_release),
      .i_unexp_valid     (ba_unexp_valid),
      .i_unexp_hdr       (ba_unexp_hdr),
      .i_pending         (ba_far_pending),
      .o_cfg_state       (a_cfg_state),
      .o_timeout_us      (a_timeout_us),
      .o_all_ones        (a_all_ones),
      .o_cpl_valid       (a_cpl_valid),
      .o_cpl_tlp         (a_cpl_tlp),
      .i_cpl_pop         (a_cpl_pop),
      .o_msg_valid       (a_msg_valid),
      .o_msg_tlp         (a_msg_tlp),
      .i_msg_pop         (a_msg_pop),
      .i_msg_chosen      (a_msg_chosen),
      .i_msg_started     (a_msg_started),
      .i_func_reset      (a_func_reset),
      .i_event           (cont_event),
      .i_fail            (cont_fail[0]),
      .i_fail_link       (cont_fail_link[0]),
      .i_cpl_chosen      (a_cpl_chosen),
      .i_cpl_started     (a_cpl_started),
      .o_init_flr        (a_init_flr),
      .o_arm             (a_arm),
      .o_cause_clear     (a_cause_clear),
      .o_dropped_clear   (a_dropped_clear),
      .o_stall_timeout_us(a_stall_timeout_us),
      .i_cont_status     (cont_status),
      .i_cont_cause      (cont_cause),
      .i_cont_hdr        (cont_hdr),
      .i_cont_dropped    (cont_dropped),
      .o_reg_write_en    (a_reg_write_en),
      .o_reg_dw          (a_reg_dw),
      .o_reg_wdata       (a_reg_wdata),
      .o_reg_read_dw     (a_reg_read_dw),
      .i_reg_rdata       (a_reg_rdata)
  );

  tnb_cfg #(
      .SIDE        (SIDE_B),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1),
      .VENDOR_ID   (VENDOR_ID),
      .DEVICE_ID   (DEVICE_ID)
  ) u_cfg_b (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_loc_valid       (b_loc_valid),
      .i_loc_req         (b_loc_req),
      .i_loc_kept        (b_loc_kept),
      .o_loc_release     (b_loc_release),
      .i_unexp_valid     (ab_unexp_valid),
      .i_unexp_hdr       (ab_unexp_hdr),
      .i_pending         (ab_far_pending),
      .o_cfg_state       (b_cfg_state),
      .o_timeout_us      (b_timeout_us),
      .o_all_ones        (b_all_ones),
      .o_cpl_valid       (b_cpl_valid),
      .o_cpl_tlp         (b_cpl_tlp),
      .i_cpl_pop         (b_cpl_pop),
      .o_msg_valid       (b_msg_valid),
      .o_msg_tlp         (b_msg_tlp),
      .i_msg_pop         (b_msg_pop),
      .i_msg_chosen      (b_msg_chosen),
      .i_msg_started     (b_msg_started),
      .i_func_reset      (b_func_reset),
      .i_event           (cont_event),
      .i_fail            (cont_fail[1]),
      .i_fail_link       (cont_fail_link[1]),
      .i_cpl_chosen      (b_cpl_chosen),
      .i_cpl_started     (b_cpl_started),
      .o_init_flr        (b_init_flr),
      .o_arm             (b_arm),
      .o_cause_clear     (b_cause_clear),
      .o_dropped_clear   (b_dropped_clear),
      .o_stall_timeout_us(b_stall_timeout_us),
      .i_cont_status     (cont_status),
      .i_cont_cause      (cont_cause),
      .i_cont_hdr        (cont_hdr),
      .i_cont_dropped    (cont_dropped),
      .o_reg_write_en    (b_reg_write_en),
      .o_reg_dw          (b_reg_dw),
      .o_reg_wdata       (b_reg_wdata),
      .o_reg_read_dw     (b_reg_read_dw),
      .i_reg_rdata       (b_reg_rdata)
  );

  // SIDE A EGRESS
  tnb_egr u_egr_a (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_tx_tdata        (o_a_tx_tdata),
      .o_tx_tkeep        (o_a_tx_tkeep),
      .o_tx_tlast        (o_a_tx_tlast),
      .o_tx_tvalid       (a_tx_tvalid),
      .i_tx_tready       (a_tx_tready),
      .i_fc_ph_limit     (i_a_fc_ph_limit),
      .i_fc_pd_limit     (i_a_fc_pd_limit),
      .i_fc_nph_limit    (i_a_fc_nph_limit),
      .i_fc_npd_limit    (i_a_fc_npd_limit),
      .i_fc_cplh_limit   (i_a_fc_cplh_limit),
      .i_fc_cpld_limit   (i_a_fc_cpld_limit),
      .i_fc_ph_infinite  (i_a_fc_ph_infinite),
      .i_fc_pd_infinite  (i_a_fc_pd_infinite),
      .i_fc_nph_infinite (i_a_fc_nph_infinite),
      .i_fc_npd_infinite (i_a_fc_npd_infinite),
      .i_fc_cplh_infinite(i_a_fc_cplh_infinite),
      .i_fc_cpld_infinite(i_a_fc_cpld_infinite),
      .i_cfg_state       (a_cfg_state),
      .i_p_valid         (ba_p_valid),
      .i_p_desc          (ba_p_desc),
      .o_p_pop           (ba_p_pop),
      .i_pld_valid       (ba_pld_out_valid),
      .i_pld_data        (ba_pld_out_data),
      .o_pld_pop         (ba_pld_pop),
      .o_pld_trim        (ba_pld_trim),
      .o_pld_owed        (ba_pld_owed),
      .o_p_retire        (ba_p_retire),
      .i_np_valid        (ba_np_valid),
      .i_np_desc         (ba_np_desc),
      .o_np_pop          (ba_np_pop),
      .i_tag_ready       (ba_tag_ready),
      .i_tag             (ba_tag),
      .o_issue_valid     (ba_issue_valid),
      .o_issue           (ba_issue),
      .o_np_started      (ba_np_started),
      .o_np_started_tag  (ba_np_started_tag),
      .i_np_abandon      (ba_np_abandon),
      .i_fcpl_valid      (ab_fcpl_valid),
      .i_fcpl_hdr        (ab_fcpl_hdr),
      .i_fcpl_beats      (ab_fcpl_beats),
      .i_fcpl_last_dw    (ab_fcpl_last_dw),
      .o_fcpl_pop        (ab_fcpl_pop),
      .i_fcpl_pld_valid  (ab_fcpl_pld_valid),
      .i_fcpl_pld_data   (ab_fcpl_pld_data),
      .o_fcpl_pld_pop    (ab_fcpl_pld_pop),
      .o_fcpl_chosen     (ab_fcpl_chosen),
      .o_fcpl_started    (ab_fcpl_started),
      .i_fcpl_recall     (ab_fcpl_recall),
      .o_fcpl_flush      (ab_fcpl_flush),
      .i_cpl_valid       (a_cpl_valid),
      .i_cpl_tlp         (a_cpl_tlp),
      .o_cpl_pop         (a_cpl_pop),
      .i_msg_valid       (a_msg_valid),
      .i_msg_tlp         (a_msg_tlp),
      .o_msg_pop         (a_msg_pop),
      .o_msg_chosen      (a_msg_chosen),
      .o_msg_started     (a_msg_started),
      .i_link_reset      (a_link_reset),
      .i_func_reset      (a_func_reset),
      .i_event           (cont_event),
      .i_event_early     (cont_event_early),
      .i_fail            (cont_fail[0]),
      .i_fail_link       (cont_fail_link[0]),
      .i_fail_stall      (cont_fail_stall[0]),
      .i_stall_timeout_us(a_stall_timeout_us),
      .i_us_tick         (us_tick),
      .o_stall           (a_stall),
      .o_drop            (a_drop_egr),
      .o_np_head_issued  (a_np_head_issued),
      .o_cpl_chosen      (a_cpl_chosen),
      .o_cpl_started     (a_cpl_started),
      .o_marker_valid    (a_marker_valid),
      .o_marker_dw       (a_marker_dw),
      .o_marker_dw_en    (a_marker_dw_en),
      .o_marker_data     (a_marker_data),
      .i_msix_valid      (a_msix_valid),
      .i_msix_tlp        (a_msix_tlp),
      .o_msix_pop        (a_msix_pop),
      .o_msix_started    (a_msix_started),
      .o_idle            (a_egr_idle)
  );

  // SIDE B EGRESS
  tnb_egr u_egr_b (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_tx_tdata        (o_b_tx_tdata),
      .o_tx_tkeep        (o_b_tx_tkeep),
      .o_tx_tlast        (o_b_tx_tlast),
      .o_tx_tvalid       (b_tx_tvalid),
      .i_tx_tready       (b_tx_tready),
      .i_fc_ph_limit     (i_b_fc_ph_limit),
      .i_fc_pd_limit     (i_b_fc_pd_limit),
      .i_fc_nph_limit    (i_b_fc_nph_limit),
      .i_fc_npd_limit    (i_b_fc_npd_limit),
      .i_fc_cplh_limit   (i_b_fc_cplh_limit),
      .i_fc_cpld_limit   (i_b_fc_cpld_limit),
      .i_fc_ph_infinite  (i_b_fc_ph_infinite),
      .i_fc_pd_infinite  (i_b_fc_pd_infinite),
      .i_fc_nph_infinite (i_b_fc_nph_infinite),
      .i_fc_npd_infinite (i_b_fc_npd_infinite),
      .i_fc_cplh_infinite(i_b_fc_cplh_infinite),
      .i_fc_cpld_infinite(i_b_fc_cpld_infinite),
      .i_cfg_state       (b_cfg_state),
      .i_p_valid         (ab_p_valid),
      .i_p_desc          (ab_p_desc),
      .o_p_pop           (ab_p_pop),
      .i_pld_valid       (ab_pld_out_valid),
      .i_pld_data        (ab_pld_out_data),
      .o_pld_pop         (ab_pld_pop),
      .o_pld_trim        (ab_pld_trim),
      .o_pld_owed        (ab_pld_owed),
      .o_p_retire        (ab_p_retire),
      .i_np_valid        (ab_np_valid),
      .i_np_desc         (ab_np_desc),
      .o_np_pop          (ab_np_pop),
      .i_tag_ready       (ab_tag_ready),
      .i_tag             (ab_tag),
      .o_issue_valid     (ab_issue_valid),
      .o_issue           (ab_issue),
      .o_np_started      (ab_np_started),
      .o_np_started_tag  (ab_np_started_tag),
      .i_np_abandon      (ab_np_abandon),
      .i_fcpl_valid      (ba_fcpl_valid),
      .i_fcpl_hdr        (ba_fcpl_hdr),
      .i_fcpl_beats      (ba_fcpl_beats),
      .i_fcpl_last_dw    (ba_fcpl_last_dw),
      .o_fcpl_pop        (ba_fcpl_pop),
      .i_fcpl_pld_valid  (ba_fcpl_pld_valid),
      .i_fcpl_pld_data   (ba_fcpl_pld_data),
      .o_fcpl_pld_pop    (ba_fcpl_pld_pop),
      .o_fcpl_chosen     (ba_fcpl_chosen),
      .o_fcpl_started    (ba_fcpl_started),
      .i_fcpl_recall     (ba_fcpl_recall),
      .o_fcpl_flush      (ba_fcpl_flush),
      .i_cpl_valid       (b_cpl_valid),
      .i_cpl_tlp         (b_cpl_tlp),
      .o_cpl_pop         (b_cpl_pop),
      .i_msg_valid       (b_msg_valid),
      .i_msg_tlp         (b_msg_tlp),
      .o_msg_pop         (b_msg_pop),
      .o_msg_chosen      (b_msg_chosen),
      .o_msg_started     (b_msg_started),
      .i_link_reset      (b_link_reset),
      .i_func_reset      (b_func_reset),
      .i_event           (cont_event),
      .i_event_early     (cont_event_early),
      .i_fail            (cont_fail[1]),
      .i_fail_link       (cont_fail_link[1]),
      .i_fail_stall      (cont_fail_stall[1]),
      .i_stall_timeout_us(b_stall_timeout_us),
      .i_us_tick         (us_tick),
      .o_stall           (b_stall),
      .o_drop            (b_drop_egr),
      .o_np_head_issued  (b_np_head_issued),
      .o_cpl_chosen      (b_cpl_chosen),
      .o_cpl_started     (b_cpl_started),
      .o_marker_valid    (b_marker_valid),
      .o_marker_dw       (b_marker_dw),
      .o_marker_dw_en    (b_marker_dw_en),
      .o_marker_data     (b_marker_data),
      .i_msix_valid      (b_msix_valid),
      .i_msix_tlp        (b_msix_tlp),
      .o_msix_pop        (b_msix_pop),
      .o_msix_started    (b_msix_started),
      .o_idle            (b_egr_idle)
  );

  // CONTAINMENT
  tnb_cont u_cont (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_a_link_up      (i_a_link_up),
      .i_a_hot_reset    (i_a_hot_reset),
      .i_a_flr          (i_a_flr),
      .i_b_link_up      (i_b_link_up),
      .i_b_hot_reset    (i_b_hot_reset),
      .i_b_flr          (i_b_flr),
      .o_a_func_reset   (a_func_reset),
      .o_b_func_reset   (b_func_reset),
      .o_a_link_reset   (a_link_reset),
      .o_b_link_reset   (b_link_reset),
      .o_event          (cont_event),
      .o_event_early    (cont_event_early),
      .o_fail           (cont_fail),
      .o_fail_link      (cont_fail_link),
      .o_fail_stall     (cont_fail_stall),
      .o_epoch          (cont_epoch),
      .o_contained      (cont_contained),
      .o_a_irq          (a_irq),
      .o_b_irq          (b_irq),
      .o_us_tick        (us_tick),
      .o_status         (cont_status),
      .o_cause          (cont_cause),
      .o_hdr            (cont_hdr),
      .o_dropped        (cont_dropped),
      .i_a_init_flr     (a_init_flr),
      .i_b_init_flr     (b_init_flr),
      .i_a_stall        (a_stall),
      .i_b_stall        (b_stall),
      .i_a_arm          (a_arm),
      .i_b_arm          (b_arm),
      .i_a_cause_clear  (a_cause_clear),
      .i_b_cause_clear  (b_cause_clear),
      .i_a_dropped_clear(a_dropped_clear),
      .i_b_dropped_clear(b_dropped_clear),
      .i_a_drop_rx      (a_drop_rx),
      .i_b_drop_rx      (b_drop_rx),
      .i_a_drop_egr     (a_drop_egr),
      .i_b_drop_egr     (b_drop_egr),
      .i_a_hdr_valid    (a_cont_hdr_valid),
      .i_a_hdr          (a_cont_hdr),
      .i_b_hdr_valid    (b_cont_hdr_valid),
      .i_b_hdr          (b_cont_hdr),
      .i_idle           (idle)
  );

  // DOORBELLS, SCRATCHPADS AND MSI-X
  tnb_msg u_msg_a (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_func_reset  (a_func_reset),
      .i_cfg_state   (a_cfg_state),
      .i_reg_write_en(a_reg_write_en),
      .i_reg_dw      (a_reg_dw),
      .i_reg_wdata   (a_reg_wdata),
      .i_reg_read_dw (a_reg_read_dw),
      .o_reg_rdata   (a_reg_rdata),
      .i_marker_valid(a_marker_valid),
      .i_marker_dw   (a_marker_dw),
      .i_marker_dw_en(a_marker_dw_en),
      .i_marker_data (a_marker_data),
      .o_msix_valid  (a_msix_valid),
      .o_msix_tlp    (a_msix_tlp),
      .i_msix_pop    (a_msix_pop),
      .i_msix_started(a_msix_started),
      .i_irq         (a_irq)
  );

  tnb_msg u_msg_b (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_func_reset  (b_func_reset),
      .i_cfg_state   (b_cfg_state),
      .i_reg_write_en(b_reg_write_en),
      .i_reg_dw      (b_reg_dw),
      .i_reg_wdata   (b_reg_wdata),
      .i_reg_read_dw (b_reg_read_dw),
      .o_reg_rdata   (b_reg_rdata),
      .i_marker_valid(b_marker_valid),
      .i_marker_dw   (b_marker_dw),
      .i_marker_dw_en(b_marker_dw_en),
      .i_marker_data (b_marker_data),
      .o_msix_valid  (b_msix_valid),
      .o_msix_tlp    (b_msix_tlp),
      .i_msix_pop    (b_msix_pop),
      .i_msix_started(b_msix_started),
      .i_irq         (b_irq)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // tnb_cont orders these writes with events by this fixed lag from the RX handshake
  a_a_cont_write_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_arm || a_cause_clear || a_dropped_clear |->
      $past(i_a_rx_tvalid && o_a_rx_tready && i_a_rx_tlast, CONT_WRITE_LAG));

  a_b_cont_write_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_arm || b_cause_clear || b_dropped_clear |->
      $past(i_b_rx_tvalid && o_b_rx_tready && i_b_rx_tlast, CONT_WRITE_LAG));

  a_link_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_a_link_up, i_a_hot_reset, i_a_flr, i_b_link_up, i_b_hot_reset, i_b_flr}
  ));
`endif

endmodule
