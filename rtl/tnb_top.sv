// Two-port non-transparent bridge top level.
module tnb_top
  import tnb_pkg::*;
#(
    parameter int          SEG_SHIFT_W0 = 20,
    parameter int          SEG_SHIFT_W1 = 36,
    parameter logic [15:0] VENDOR_ID    = 16'hFEDC,
    parameter logic [15:0] DEVICE_ID    = 16'h0B01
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
  logic ab_p_retire;
  logic ab_np_valid;
  np_desc_t ab_np_desc;
  logic ab_np_pop;
  logic ab_cpld_valid;
  cpl_desc_t ab_cpld_desc;
  logic ab_cpld_pop;

  // tag tracker AB: pieces on TX B, completions from RX B, answers on TX A
  logic ab_tag_ready;
  logic [TAG_W-1:0] ab_tag;
  logic ab_issue_valid;
  npt_issue_t ab_issue;
  logic ab_np_started;
  logic [TAG_W-1:0] ab_np_started_tag;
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
  logic ba_p_retire;
  logic ba_np_valid;
  np_desc_t ba_np_desc;
  logic ba_np_pop;
  logic ba_cpld_valid;
  cpl_desc_t ba_cpld_desc;
  logic ba_cpld_pop;

  // tag tracker BA: pieces on TX A, completions from RX A, answers on TX B
  logic ba_tag_ready;
  logic [TAG_W-1:0] ba_tag;
  logic ba_issue_valid;
  npt_issue_t ba_issue;
  logic ba_np_started;
  logic [TAG_W-1:0] ba_np_started_tag;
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
  logic ba_cost_release_valid;
  logic [COST_W-1:0] ba_cost_release;

  // SIDE A LOCAL
  logic a_loc_valid;
  loc_req_t a_loc_req;
  logic a_loc_release;
  logic a_cpl_valid;
  loc_tlp_t a_cpl_tlp;
  logic a_cpl_pop;
  logic a_msg_valid;
  loc_tlp_t a_msg_tlp;
  logic a_msg_pop;
  logic a_msg_started;
  logic [TIMEOUT_US_W-1:0] a_timeout_us;
  logic a_all_ones;

  // completions received on RX A
  logic a_rxcpl_valid;
  tlp_hdr_t a_rxcpl_hdr;
  logic [ARRIVAL_W-1:0] a_rxcpl_stamp;
  logic a_rxcpl_beat_valid;
  logic [DATA_W-1:0] a_rxcpl_beat_data;
  logic a_rxcpl_beat_last;
  logic a_rxcpl_abort;

  // SIDE B LOCAL
  logic b_loc_valid;
  loc_req_t b_loc_req;
  logic b_loc_release;
  logic b_cpl_valid;
  loc_tlp_t b_cpl_tlp;
  logic b_cpl_pop;
  logic b_msg_valid;
  loc_tlp_t b_msg_tlp;
  logic b_msg_pop;
  logic b_msg_started;
  logic [TIMEOUT_US_W-1:0] b_timeout_us;
  logic b_all_ones;

  // completions received on RX B
  logic b_rxcpl_valid;
  tlp_hdr_t b_rxcpl_hdr;
  logic [ARRIVAL_W-1:0] b_rxcpl_stamp;
  logic b_rxcpl_beat_valid;
  logic [DATA_W-1:0] b_rxcpl_beat_data;
  logic b_rxcpl_beat_last;
  logic b_rxcpl_abort;

  // PORT HANDSHAKES IN RESET
  // The unit registers clear only at the first clock edge of the reset, so the port
  // handshakes are gated with the reset itself to keep any transfer from being taken
  // in that cycle.
  logic a_rx_tready;
  logic a_np_grant;
  logic a_tx_tvalid;
  logic b_rx_tready;
  logic b_np_grant;
  logic b_tx_tvalid;

  assign o_a_rx_tready = a_rx_tready && i_rst_n;
  assign o_a_np_grant  = a_np_grant && i_rst_n;
  assign o_a_tx_tvalid = a_tx_tvalid && i_rst_n;
  assign o_b_rx_tready = b_rx_tready && i_rst_n;
  assign o_b_np_grant  = b_np_grant && i_rst_n;
  assign o_b_tx_tvalid = b_tx_tvalid && i_rst_n;

  // Containment is not built yet, so no function reset reaches the tables and the
  // link-state inputs are not acted on.
  logic func_reset_none;

  assign func_reset_none = 1'b0;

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
      .i_rx_tvalid         (i_a_rx_tvalid),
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
      .i_loc_release       (a_loc_release)
  );

  tnb_xlat u_xlat_a (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_reset   (func_reset_none),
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
      .i_rx_tvalid         (i_b_rx_tvalid),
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
      .i_loc_release       (b_loc_release)
  );

  tnb_xlat u_xlat_b (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_func_reset   (func_reset_none),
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
  tnb_ord u_ord_ab (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_p_hdr_valid(ab_p_hdr_valid),
      .i_p_hdr      (ab_p_hdr),
      .i_pld_valid  (ab_pld_in_valid),
      .i_pld_data   (ab_pld_in_data),
      .i_pld_commit (ab_pld_commit),
      .i_pld_abort  (ab_pld_abort),
      .o_p_hdr_free (ab_p_hdr_free),
      .o_pld_free   (ab_pld_free),
      .o_p_valid    (ab_p_valid),
      .o_p_desc     (ab_p_desc),
      .i_p_pop      (ab_p_pop),
      .o_pld_valid  (ab_pld_out_valid),
      .o_pld_data   (ab_pld_out_data),
      .i_pld_pop    (ab_pld_pop),
      .i_p_drop     (ab_p_drop),
      .i_p_retire   (ab_p_retire),
      .i_np_valid   (ab_np_in_valid),
      .i_np_desc    (ab_np_in_desc),
      .o_np_valid   (ab_np_valid),
      .o_np_desc    (ab_np_desc),
      .i_np_pop     (ab_np_pop),
      .o_np_release (ab_np_release),
      .i_cpld_valid (ba_desc_valid),
      .i_cpld_desc  (ba_desc),
      .o_cpld_valid (ab_cpld_valid),
      .o_cpld_desc  (ab_cpld_desc),
      .i_cpld_pop   (ab_cpld_pop)
  );

  // ORDERING B TO A
  tnb_ord u_ord_ba (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_p_hdr_valid(ba_p_hdr_valid),
      .i_p_hdr      (ba_p_hdr),
      .i_pld_valid  (ba_pld_in_valid),
      .i_pld_data   (ba_pld_in_data),
      .i_pld_commit (ba_pld_commit),
      .i_pld_abort  (ba_pld_abort),
      .o_p_hdr_free (ba_p_hdr_free),
      .o_pld_free   (ba_pld_free),
      .o_p_valid    (ba_p_valid),
      .o_p_desc     (ba_p_desc),
      .i_p_pop      (ba_p_pop),
      .o_pld_valid  (ba_pld_out_valid),
      .o_pld_data   (ba_pld_out_data),
      .i_pld_pop    (ba_pld_pop),
      .i_p_drop     (ba_p_drop),
      .i_p_retire   (ba_p_retire),
      .i_np_valid   (ba_np_in_valid),
      .i_np_desc    (ba_np_in_desc),
      .o_np_valid   (ba_np_valid),
      .o_np_desc    (ba_np_desc),
      .i_np_pop     (ba_np_pop),
      .o_np_release (ba_np_release),
      .i_cpld_valid (ab_desc_valid),
      .i_cpld_desc  (ab_desc),
      .o_cpld_valid (ba_cpld_valid),
      .o_cpld_desc  (ba_cpld_desc),
      .i_cpld_pop   (ba_cpld_pop)
  );

  // TAG TRACKER A TO B
  tnb_npt u_npt_ab (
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
      .i_fcpl_started      (ab_fcpl_started),
      .o_cost_release_valid(ab_cost_release_valid),
      .o_cost_release      (ab_cost_release)
  );

  // TAG TRACKER B TO A
  tnb_npt u_npt_ba (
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
      .i_fcpl_started      (ba_fcpl_started),
      .o_cost_release_valid(ba_cost_release_valid),
      .o_cost_release      (ba_cost_release)
  );

  // CONFIGURATION AND REGISTERS
  tnb_cfg #(
      .SIDE        (SIDE_A),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1),
      .VENDOR_ID   (VENDOR_ID),
      .DEVICE_ID   (DEVICE_ID)
  ) u_cfg_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_loc_valid  (a_loc_valid),
      .i_loc_req    (a_loc_req),
      .o_loc_release(a_loc_release),
      .i_unexp_valid(ba_unexp_valid),
      .i_unexp_hdr  (ba_unexp_hdr),
      .o_cfg_state  (a_cfg_state),
      .o_timeout_us (a_timeout_us),
      .o_all_ones   (a_all_ones),
      .o_cpl_valid  (a_cpl_valid),
      .o_cpl_tlp    (a_cpl_tlp),
      .i_cpl_pop    (a_cpl_pop),
      .o_msg_valid  (a_msg_valid),
      .o_msg_tlp    (a_msg_tlp),
      .i_msg_pop    (a_msg_pop),
      .i_msg_started(a_msg_started)
  );

  tnb_cfg #(
      .SIDE        (SIDE_B),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1),
      .VENDOR_ID   (VENDOR_ID),
      .DEVICE_ID   (DEVICE_ID)
  ) u_cfg_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_loc_valid  (b_loc_valid),
      .i_loc_req    (b_loc_req),
      .o_loc_release(b_loc_release),
      .i_unexp_valid(ab_unexp_valid),
      .i_unexp_hdr  (ab_unexp_hdr),
      .o_cfg_state  (b_cfg_state),
      .o_timeout_us (b_timeout_us),
      .o_all_ones   (b_all_ones),
      .o_cpl_valid  (b_cpl_valid),
      .o_cpl_tlp    (b_cpl_tlp),
      .i_cpl_pop    (b_cpl_pop),
      .o_msg_valid  (b_msg_valid),
      .o_msg_tlp    (b_msg_tlp),
      .i_msg_pop    (b_msg_pop),
      .i_msg_started(b_msg_started)
  );

  // SIDE A EGRESS
  tnb_egr u_egr_a (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_tx_tdata        (o_a_tx_tdata),
      .o_tx_tkeep        (o_a_tx_tkeep),
      .o_tx_tlast        (o_a_tx_tlast),
      .o_tx_tvalid       (a_tx_tvalid),
      .i_tx_tready       (i_a_tx_tready),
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
      .o_fcpl_started    (ab_fcpl_started),
      .i_cpl_valid       (a_cpl_valid),
      .i_cpl_tlp         (a_cpl_tlp),
      .o_cpl_pop         (a_cpl_pop),
      .i_msg_valid       (a_msg_valid),
      .i_msg_tlp         (a_msg_tlp),
      .o_msg_pop         (a_msg_pop),
      .o_msg_started     (a_msg_started)
  );

  // SIDE B EGRESS
  tnb_egr u_egr_b (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_tx_tdata        (o_b_tx_tdata),
      .o_tx_tkeep        (o_b_tx_tkeep),
      .o_tx_tlast        (o_b_tx_tlast),
      .o_tx_tvalid       (b_tx_tvalid),
      .i_tx_tready       (i_b_tx_tready),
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
      .o_fcpl_started    (ba_fcpl_started),
      .i_cpl_valid       (b_cpl_valid),
      .i_cpl_tlp         (b_cpl_tlp),
      .o_cpl_pop         (b_cpl_pop),
      .i_msg_valid       (b_msg_valid),
      .i_msg_tlp         (b_msg_tlp),
      .o_msg_pop         (b_msg_pop),
      .o_msg_started     (b_msg_started)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_link_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_a_link_up, i_a_hot_reset, i_a_flr, i_b_link_up, i_b_hot_reset, i_b_flr}
  ));
`endif

endmodule
