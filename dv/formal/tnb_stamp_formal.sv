// Receive pipeline feeding the tag tracker and its buffer as in tnb_top, for the completion stamps.
module tnb_stamp_formal
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS       = tnb_pkg::TAGS,
    parameter  int TAG_W      = tnb_pkg::TAG_W,
    parameter  int SHORT_TAGS = tnb_pkg::SHORT_TAGS,
    localparam int LINE_W     = TAG_W + $clog2(SLOT_LINES),
    localparam int RELEASE_W  = (TAG_W > COST_W) ? TAG_W : COST_W
    // verilator lint_on VARHIDDEN
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_func_reset,
    input logic                    i_link_reset,
    input logic                    i_init_flr,
    input logic                    i_fail,
    input logic                    i_fail_stall,
    input logic                    i_contained,
    input logic                    i_epoch,
    input logic [      DATA_W-1:0] i_rx_tdata,
    input logic [      KEEP_W-1:0] i_rx_tkeep,
    input logic                    i_rx_tlast,
    input logic                    i_rx_tvalid,
    input cfg_state_t              i_cfg_state,
    input logic                    i_all_ones,
    input logic                    i_far_master_enable,
    input logic                    i_seg_valid,
    input logic [  SEG_BASE_W-1:0] i_seg_base,
    input logic                    i_rid_ok,
    input logic [             1:0] i_table_hit,
    input logic [            63:0] i_table_rdata,
    input logic [             5:0] i_p_hdr_free,
    input logic [             7:0] i_pld_free,
    input logic                    i_np_release,
    input logic                    i_cost_release_valid,
    input logic [      COST_W-1:0] i_cost_release,
    input logic                    i_loc_release,
    input cfg_state_t              i_far_cfg,
    input logic [TIMEOUT_US_W-1:0] i_timeout_us,
    input logic                    i_issue_valid,
    input npt_issue_t              i_issue,
    input logic                    i_np_started,
    input logic [       TAG_W-1:0] i_np_started_tag,
    input logic                    i_release_valid,
    input logic [   RELEASE_W-1:0] i_release_tag,
    input logic                    i_release_drop,
    input logic                    i_release_ans,
    input logic                    i_answer_started,
    input logic [       TAG_W-1:0] i_answer_started_tag,
    input logic                    i_take,
    input logic [       TAG_W-1:0] i_take_tag,
    input logic                    i_commit,
    input logic [       TAG_W-1:0] i_commit_tag,
    input logic                    i_event,
    input logic                    i_near_fail,
    input logic                    i_far_fail,
    input logic                    i_far_link,
    input logic                    i_rd_valid,
    input logic [      LINE_W-1:0] i_rd_line
);

  // RECEIVE PIPELINE
  logic                 p_hdr_valid;
  logic                 p_drop;
  logic                 cpl_valid;
  tlp_hdr_t             cpl_hdr;
  logic [ARRIVAL_W-1:0] cpl_stamp;
  logic                 cpl_beat_valid;
  logic [   DATA_W-1:0] cpl_beat_data;
  logic                 cpl_beat_last;
  logic                 cpl_abort;

  tnb_rx u_rx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_func_reset        (i_func_reset),
      .i_link_reset        (i_link_reset),
      .i_init_flr          (i_init_flr),
      .i_fail              (i_fail),
      .i_fail_stall        (i_fail_stall),
      .i_contained         (i_contained),
      .i_epoch             (i_epoch),
      .i_rx_tdata          (i_rx_tdata),
      .i_rx_tkeep          (i_rx_tkeep),
      .i_rx_tlast          (i_rx_tlast),
      .i_rx_tvalid         (i_rx_tvalid),
      .o_rx_tready         (),
      .o_np_grant          (),
      .i_cfg_state         (i_cfg_state),
      .i_all_ones          (i_all_ones),
      .i_far_master_enable (i_far_master_enable),
      .o_lookup_valid      (),
      .o_lookup_window     (),
      .o_lookup_index      (),
      .o_lookup_rid        (),
      .o_table_valid       (),
      .o_table_write       (),
      .o_table_dw          (),
      .o_table_dw_en       (),
      .o_table_data        (),
      .i_seg_valid         (i_seg_valid),
      .i_seg_base          (i_seg_base),
      .i_rid_ok            (i_rid_ok),
      .i_table_hit         (i_table_hit),
      .i_table_rdata       (i_table_rdata),
      .o_p_hdr_valid       (p_hdr_valid),
      .o_p_hdr             (),
      .o_p_drop            (p_drop),
      .o_pld_valid         (),
      .o_pld_data          (),
      .o_pld_commit        (),
      .o_pld_abort         (),
      .i_p_hdr_free        (i_p_hdr_free),
      .i_pld_free          (i_pld_free),
      .o_np_valid          (),
      .o_np_desc           (),
      .i_np_release        (i_np_release),
      .i_cost_release_valid(i_cost_release_valid),
      .i_cost_release      (i_cost_release),
      .o_cpl_valid         (cpl_valid),
      .o_cpl_hdr           (cpl_hdr),
      .o_cpl_stamp         (cpl_stamp),
      .o_cpl_beat_valid    (cpl_beat_valid),
      .o_cpl_beat_data     (cpl_beat_data),
      .o_cpl_beat_last     (cpl_beat_last),
      .o_cpl_abort         (cpl_abort),
      .o_loc_valid         (),
      .o_loc_req           (),
      .o_loc_kept          (),
      .i_loc_release       (i_loc_release),
      .o_drop              (),
      .o_cont_hdr_valid    (),
      .o_cont_hdr          (),
      .o_idle              ()
  );

  // TAG TRACKER AND BUFFER
  logic                  fill_valid;
  logic [     TAG_W-1:0] fill_tag;
  logic [           6:0] fill_dw;
  logic [           6:0] fill_dws;
  logic                  part_written;
  logic [     TAG_W-1:0] part_written_tag;
  logic                  desc_valid;
  cpl_desc_t             desc;

  tnb_npt_tags #(
      .TAGS      (TAGS),
      .TAG_W     (TAG_W),
      .SHORT_TAGS(SHORT_TAGS)
  ) u_tags (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_far_cfg           (i_far_cfg),
      .i_timeout_us        (i_timeout_us),
      .o_tag_ready         (),
      .o_tag               (),
      .i_issue_valid       (i_issue_valid),
      .i_issue             (i_issue),
      .i_np_started        (i_np_started),
      .i_np_started_tag    (i_np_started_tag),
      .o_np_abandon        (),
      .i_cpl_valid         (cpl_valid),
      .i_cpl_hdr           (cpl_hdr),
      .i_cpl_stamp         (cpl_stamp),
      .i_cpl_beat_valid    (cpl_beat_valid),
      .i_cpl_beat_last     (cpl_beat_last),
      .i_cpl_abort         (cpl_abort),
      .o_fill_valid        (fill_valid),
      .o_fill_tag          (fill_tag),
      .o_fill_dw           (fill_dw),
      .o_fill_dws          (fill_dws),
      .i_part_written      (part_written),
      .i_part_written_tag  (part_written_tag),
      .o_unexp_valid       (),
      .o_unexp_hdr         (),
      .o_desc_valid        (desc_valid),
      .o_desc              (desc),
      .i_release_valid     (i_release_valid),
      .i_release_tag       (i_release_tag),
      .i_release_drop      (i_release_drop),
      .i_release_ans       (i_release_ans),
      .i_answer_started    (i_answer_started),
      .i_answer_started_tag(i_answer_started_tag),
      .i_take              (i_take),
      .i_take_tag          (i_take_tag),
      .i_commit            (i_commit),
      .i_commit_tag        (i_commit_tag),
      .i_event             (i_event),
      .i_near_fail         (i_near_fail),
      .i_far_fail          (i_far_fail),
      .i_far_link          (i_far_link),
      .o_read_kind         (),
      .o_read_orphan       (),
      .o_read_stranded     (),
      .o_read_gen          (),
      .o_reads_idle        (),
      .o_cost_release_valid(),
      .o_cost_release      ()
  );

  tnb_npt_buf #(
      .TAGS (TAGS),
      .TAG_W(TAG_W)
  ) u_buf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cpl_valid       (cpl_valid),
      .i_cpl_beat_valid  (cpl_beat_valid),
      .i_cpl_beat_data   (cpl_beat_data),
      .i_cpl_beat_last   (cpl_beat_last),
      .i_cpl_abort       (cpl_abort),
      .i_fill_valid      (fill_valid),
      .i_fill_tag        (fill_tag),
      .i_fill_dw         (fill_dw),
      .i_fill_dws        (fill_dws),
      .o_part_written    (part_written),
      .o_part_written_tag(part_written_tag),
      .i_rd_valid        (i_rd_valid),
      .i_rd_line         (i_rd_line),
      .o_rd_stall        (),
      .o_rd_data         ()
  );

  // NUMBERING
  logic [ARRIVAL_W-1:0] number_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      number_r <= '0;
    end else begin
      number_r <= number_r + ARRIVAL_W'(p_hdr_valid || p_drop);
    end
  end

  // RULES
  // The stamp window that the ordering proof of tnb_ord assumes for a completion held behind
  // writes: less than half the ring behind the numbering, or one ahead of it
  localparam int CPL_STAMP_LAG = 2 ** (ARRIVAL_W - 1) - 1;

  logic [ARRIVAL_W-1:0] desc_lag;
  logic                 desc_window;

  assign desc_lag    = number_r - desc.stamp;
  assign desc_window = !desc_valid || desc.bypass || (desc_lag <= ARRIVAL_W'(CPL_STAMP_LAG))
      || (desc_lag == '1);

  // Proofs start in reset, and a link reset comes with a function reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_link_in_func : assume (!i_link_reset || i_func_reset);
      p_desc_window : assert (desc_window);
      c_desc_ordered : cover (desc_valid && !desc.bypass);
    end
  end

endmodule
