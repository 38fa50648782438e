// Tag tracker of one read direction: proxy tags, completion buffer and answer emission.
module tnb_npt
  import tnb_pkg::*;
  import tnb_npt_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS       = tnb_pkg::TAGS,
    parameter  int TAG_W      = tnb_pkg::TAG_W,
    parameter  int SHORT_TAGS = tnb_pkg::SHORT_TAGS,
    localparam int LINE_W     = TAG_W + $clog2(SLOT_LINES),
    localparam int RELEASE_W  = (TAG_W > COST_W) ? TAG_W : COST_W  // head tag or answer cost
    // verilator lint_on VARHIDDEN
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cfg_state_t                      i_near_cfg,
    input  cfg_state_t                      i_far_cfg,
    input  logic       [  TIMEOUT_US_W-1:0] i_timeout_us,
    input  logic                            i_all_ones,
    output logic                            o_tag_ready,
    output logic       [tnb_pkg::TAG_W-1:0] o_tag,
    input  logic                            i_issue_valid,
    input  npt_issue_t                      i_issue,
    input  logic                            i_np_started,
    input  logic       [tnb_pkg::TAG_W-1:0] i_np_started_tag,
    output logic                            o_np_abandon,
    input  logic                            i_cpl_valid,
    input  tlp_hdr_t                        i_cpl_hdr,
    input  logic       [     ARRIVAL_W-1:0] i_cpl_stamp,
    input  logic                            i_cpl_beat_valid,
    input  logic       [        DATA_W-1:0] i_cpl_beat_data,
    input  logic                            i_cpl_beat_last,
    input  logic                            i_cpl_abort,
    output logic                            o_unexp_valid,
    output tlp_hdr_t                        o_unexp_hdr,
    output logic                            o_desc_valid,
    output cpl_desc_t                       o_desc,
    input  logic                            i_head_valid,
    input  cpl_desc_t                       i_head,
    output logic                            o_head_pop,
    output logic                            o_fcpl_valid,
    output tlp_hdr_t                        o_fcpl_hdr,
    output logic       [       BEATS_W-1:0] o_fcpl_beats,
    output logic       [       BEAT_DW-1:0] o_fcpl_last_dw,
    input  logic                            i_fcpl_pop,
    output logic                            o_fcpl_pld_valid,
    output logic       [        DATA_W-1:0] o_fcpl_pld_data,
    input  logic                            i_fcpl_pld_pop,
    input  logic                            i_fcpl_chosen,
    input  logic                            i_fcpl_started,
    output logic                            o_fcpl_recall,
    input  logic                            i_fcpl_flush,          // egress of side X flushed
    output logic                            o_cost_release_valid,
    output logic       [        COST_W-1:0] o_cost_release,
    input  logic                            i_event,
    input  logic                            i_near_fail,
    input  logic                            i_far_fail,
    input  logic                            i_near_link,
    input  logic                            i_far_link,
    input  logic                            i_ans_valid,
    input  np_desc_t                        i_ans_desc,
    output logic                            o_ans_pop,
    output logic                            o_far_pending,         // Transactions Pending of side Y
    output logic                            o_idle
);

  // SIZE
  // A buffer line is the tag followed by the line in its slot, so TAGS is a power of two. Eight
  // tags hold the pieces of a 4 KB read at an MRRS of 512 bytes. At the full size the buffer
  // must have the shape that the package gives.
  localparam bit FULL_SIZE = (TAGS == tnb_pkg::TAGS);

  if ((TAGS != (1 << TAG_W)) || (TAGS < 8) || (TAGS > tnb_pkg::TAGS) || (SHORT_TAGS < 1)
      || (SHORT_TAGS > TAGS)
      || (FULL_SIZE && ((LINE_W != tnb_pkg::LINE_W) || (TAGS * SLOT_LINES / BANKS != BANK_LINES))))
  begin : g_bad_size
    $error(
        "tnb_npt: TAGS must be 2**TAG_W from 8 to %0d, and SHORT_TAGS from 1 to TAGS", tnb_pkg::TAGS
    );
  end

  // TAGS TOWARD THE EGRESS
  // The egress only starts a tag that was shown ready, so the bits above TAG_W are zero
  logic [TAG_W-1:0] ready_tag;
  logic [TAG_W-1:0] started_tag;

  assign o_tag       = tnb_pkg::TAG_W'(ready_tag);
  assign started_tag = TAG_W'(i_np_started_tag);

  if (TAG_W < tnb_pkg::TAG_W) begin : g_started_high
    logic unused_started_high;

    assign unused_started_high = ^i_np_started_tag[tnb_pkg::TAG_W-1:TAG_W];
  end

  // FILL, tags to buffer
  logic              fill_valid;
  logic [ TAG_W-1:0] fill_tag;
  logic [       6:0] fill_dw;
  logic [       6:0] fill_dws;
  logic              part_written;
  logic [ TAG_W-1:0] part_written_tag;

  // BUFFER READS, payload datapath to buffer
  logic              rd_valid;
  logic [LINE_W-1:0] rd_line;
  logic              rd_stall;
  logic [DATA_W-1:0] rd_data;

  // PAYLOAD SIDE, emission to its payload datapath
  localparam int PLD_DEPTH = 8;
  localparam int PLD_COUNT_W = $clog2(PLD_DEPTH + 1);

  logic                            cmd_valid;
  seq_cmd_t                        cmd;
  logic                            cmd_hold;
  logic                            cmd_pop;
  logic                            seq_busy;
  logic                            data_idle;
  logic     [      TAG_W-1:0]      link_tag;
  logic     [      TAG_W-1:0]      link_next;
  logic     [     SLOT_W-1:0]      link_last_line;
  logic                            tag_done;
  logic                            head_done;
  logic     [      TAG_W-1:0]      done_tag;
  logic     [     RING_W-1:0]      done_slot;
  logic                            cpl_done;
  logic                            cpl_done_beats;
  logic                            pld_pop;
  logic     [PLD_COUNT_W-1:0]      pld_count;

  // RELEASES, emission to tags
  logic                            release_valid;
  logic     [  RELEASE_W-1:0]      release_tag;
  logic                            release_drop;
  logic                            release_ans;
  logic                            answer_started;
  logic     [      TAG_W-1:0]      answer_started_tag;

  // CONTAINMENT, tags to emission
  logic                            take;
  logic     [      TAG_W-1:0]      take_tag;
  logic                            commit;
  logic     [      TAG_W-1:0]      commit_tag;
  logic     [       TAGS-1:0]      read_gen;
  logic     [       TAGS-1:0][1:0] read_kind;
  logic     [       TAGS-1:0]      read_orphan;
  logic     [       TAGS-1:0]      read_stranded;
  logic                            reads_idle;
  logic                            emit_idle;
  logic                            idle_r;

  tnb_npt_tags #(
      .TAGS      (TAGS),
      .TAG_W     (TAG_W),
      .SHORT_TAGS(SHORT_TAGS)
  ) u_tags (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_far_cfg           (i_far_cfg),
      .i_timeout_us        (i_timeout_us),
      .o_tag_ready         (o_tag_ready),
      .o_tag               (ready_tag),
      .i_issue_valid       (i_issue_valid),
      .i_issue             (i_issue),
      .i_np_started        (i_np_started),
      .i_np_started_tag    (started_tag),
      .o_np_abandon        (o_np_abandon),
      .i_cpl_valid         (i_cpl_valid),
      .i_cpl_hdr           (i_cpl_hdr),
      .i_cpl_stamp         (i_cpl_stamp),
      .i_cpl_beat_valid    (i_cpl_beat_valid),
      .i_cpl_beat_last     (i_cpl_beat_last),
      .i_cpl_abort         (i_cpl_abort),
      .o_fill_valid        (fill_valid),
      .o_fill_tag          (fill_tag),
      .o_fill_dw           (fill_dw),
      .o_fill_dws          (fill_dws),
      .i_part_written      (part_written),
      .i_part_written_tag  (part_written_tag),
      .o_unexp_valid       (o_unexp_valid),
      .o_unexp_hdr         (o_unexp_hdr),
      .o_desc_valid        (o_desc_valid),
      .o_desc              (o_desc),
      .i_release_valid     (release_valid),
      .i_release_tag       (release_tag),
      .i_release_drop      (release_drop),
      .i_release_ans       (release_ans),
      .i_answer_started    (answer_started),
      .i_answer_started_tag(answer_started_tag),
      .i_take              (take),
      .i_take_tag          (take_tag),
      .i_commit            (commit),
      .i_commit_tag        (commit_tag),
      .i_event             (i_event),
      .i_near_fail         (i_near_fail),
      .i_far_fail          (i_far_fail),
      .i_far_link          (i_far_link),
      .o_read_kind         (read_kind),
      .o_read_orphan       (read_orphan),
      .o_read_stranded     (read_stranded),
      .o_read_gen          (read_gen),
      .o_reads_idle        (reads_idle),
      .o_far_pending       (o_far_pending),
      .o_cost_release_valid(o_cost_release_valid),
      .o_cost_release      (o_cost_release)
  );

  tnb_npt_buf #(
      .TAGS (TAGS),
      .TAG_W(TAG_W)
  ) u_buf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cpl_valid       (i_cpl_valid),
      .i_cpl_beat_valid  (i_cpl_beat_valid),
      .i_cpl_beat_data   (i_cpl_beat_data),
      .i_cpl_beat_last   (i_cpl_beat_last),
      .i_cpl_abort       (i_cpl_abort),
      .i_fill_valid      (fill_valid),
      .i_fill_tag        (fill_tag),
      .i_fill_dw         (fill_dw),
      .i_fill_dws        (fill_dws),
      .o_part_written    (part_written),
      .o_part_written_tag(part_written_tag),
      .i_rd_valid        (rd_valid),
      .i_rd_line         (rd_line),
      .o_rd_stall        (rd_stall),
      .o_rd_data         (rd_data)
  );

  tnb_npt_emit #(
      .TAGS     (TAGS),
      .TAG_W    (TAG_W),
      .PLD_DEPTH(PLD_DEPTH)
  ) u_emit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_near_cfg          (i_near_cfg),
      .i_all_ones          (i_all_ones),
      .i_issue_valid       (i_issue_valid),
      .i_issue             (i_issue),
      .i_issue_tag         (ready_tag),
      .i_head_valid        (i_head_valid),
      .i_head              (i_head),
      .o_head_pop          (o_head_pop),
      .i_ans_valid         (i_ans_valid),
      .i_ans_desc          (i_ans_desc),
      .o_ans_pop           (o_ans_pop),
      .i_read_kind         (read_kind),
      .i_read_orphan       (read_orphan),
      .i_read_stranded     (read_stranded),
      .i_read_gen          (read_gen),
      .i_event_near        (i_event && i_near_fail),
      .i_event_far         (i_event && i_far_fail),
      .i_event_cut         (i_event && i_near_link),
      .o_take              (take),
      .o_take_tag          (take_tag),
      .o_commit            (commit),
      .o_commit_tag        (commit_tag),
      .o_cmd_valid         (cmd_valid),
      .o_cmd               (cmd),
      .o_cmd_hold          (cmd_hold),
      .i_cmd_pop           (cmd_pop),
      .i_seq_busy          (seq_busy),
      .i_data_idle         (data_idle),
      .i_link_tag          (link_tag),
      .o_link_next         (link_next),
      .o_link_last_line    (link_last_line),
      .i_tag_done          (tag_done),
      .i_head_done         (head_done),
      .i_done_tag          (done_tag),
      .i_done_slot         (done_slot),
      .i_cpl_done          (cpl_done),
      .i_cpl_done_beats    (cpl_done_beats),
      .i_pld_valid         (o_fcpl_pld_valid),
      .o_pld_pop           (pld_pop),
      .i_pld_count         (pld_count),
      .o_release_valid     (release_valid),
      .o_release_tag       (release_tag),
      .o_release_drop      (release_drop),
      .o_release_ans       (release_ans),
      .o_answer_started    (answer_started),
      .o_answer_started_tag(answer_started_tag),
      .o_fcpl_valid        (o_fcpl_valid),
      .o_fcpl_hdr          (o_fcpl_hdr),
      .o_fcpl_beats        (o_fcpl_beats),
      .o_fcpl_last_dw      (o_fcpl_last_dw),
      .i_fcpl_pop          (i_fcpl_pop),
      .i_fcpl_pld_pop      (i_fcpl_pld_pop),
      .i_fcpl_chosen       (i_fcpl_chosen),
      .i_fcpl_started      (i_fcpl_started),
      .o_fcpl_recall       (o_fcpl_recall),
      .i_fcpl_flush        (i_fcpl_flush),
      .o_idle              (emit_idle)
  );

  tnb_npt_emit_data #(
      .TAGS     (TAGS),
      .TAG_W    (TAG_W),
      .PLD_DEPTH(PLD_DEPTH)
  ) u_data (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmd_valid         (cmd_valid),
      .i_cmd_buffer        (cmd.buffer),
      .i_cmd_data          (cmd.data),
      .i_cmd_count         (cmd.count),
      .i_cmd_flush         (cmd.flush),
      .i_cmd_start         (cmd.start),
      .i_cmd_last          (cmd.last),
      .i_cmd_head_tag      (TAG_W'(cmd.head_tag)),
      .i_cmd_head_last_line(cmd.head_last_line),
      .i_cmd_head_next     (TAG_W'(cmd.head_next)),
      .i_cmd_line          (cmd.line),
      .i_cmd_shift         (cmd.shift),
      .i_cmd_answer_only   (cmd.answer_only),
      .i_cmd_gen           (cmd.gen),
      .i_cmd_slot          (cmd.slot),
      .i_read_gen          (read_gen),
      .i_cmd_hold          (cmd_hold),
      .o_cmd_pop           (cmd_pop),
      .o_seq_busy          (seq_busy),
      .o_idle              (data_idle),
      .o_link_tag          (link_tag),
      .i_link_next         (link_next),
      .i_link_last_line    (link_last_line),
      .o_rd_valid          (rd_valid),
      .o_rd_line           (rd_line),
      .i_rd_stall          (rd_stall),
      .i_rd_data           (rd_data),
      .o_tag_done          (tag_done),
      .o_head_done         (head_done),
      .o_done_tag          (done_tag),
      .o_done_slot         (done_slot),
      .o_cpl_done          (cpl_done),
      .o_cpl_done_beats    (cpl_done_beats),
      .o_pld_valid         (o_fcpl_pld_valid),
      .o_pld_data          (o_fcpl_pld_data),
      .i_pld_pop           (pld_pop),
      .o_pld_count         (pld_count)
  );

  // IDLE
  // Registered, so it follows the state by one cycle and is never high in the cycle of an event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= reads_idle && emit_idle && !i_ans_valid && !i_event;
    end
  end

  assign o_idle = idle_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ans_pop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ans_pop |-> i_ans_valid);

  a_event_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_event, i_ans_valid}));

  a_fail_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> !$isunknown(
      {i_near_fail, i_far_fail, i_near_link, i_far_link}
  ) && (i_near_fail || i_far_fail));

  a_link_of_failed_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event |-> (!i_near_link || i_near_fail) && (!i_far_link || i_far_fail));

  // Tags from the other units are tags this unit showed or pushed, so they are below TAGS
  localparam logic [tnb_pkg::TAG_W:0] TAG_LIMIT = (tnb_pkg::TAG_W + 1)'(TAGS);

  a_started_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_started |-> {1'b0, i_np_started_tag} < TAG_LIMIT);

  a_head_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid |-> {1'b0, i_head.head_tag} < TAG_LIMIT);

  // Tags issued and not yet released by the emission
  logic [TAGS-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (release_valid && !release_ans) begin
        held_r[TAG_W'(release_tag)] <= 1'b0;
      end
      if (i_issue_valid) begin
        held_r[ready_tag] <= 1'b1;
      end
    end
  end

  a_answer_of_held_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_pop |-> held_r[TAG_W'(i_head.head_tag)]);

  a_rd_of_held_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid |-> held_r[rd_line[LINE_W-1:SLOT_W]]);

  // A stranded read's head tag was released once already, and its drop names it again
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid && !release_ans && !release_drop |-> held_r[TAG_W'(release_tag)]);

  a_idle_owes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !o_fcpl_valid && !o_fcpl_pld_valid && !o_desc_valid);

  // An idle emission lets a stranded read go within a few cycles, so none is left to hold
  // the flush
  localparam int STRAND_WAIT_MAX = 12;

  logic [3:0] strand_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strand_wait_r <= '0;
    end else if (emit_idle && (read_stranded != '0) && (read_stranded == $past(
            read_stranded
        ))) begin
      strand_wait_r <= strand_wait_r + 1'b1;
    end else begin
      strand_wait_r <= '0;
    end
  end

  a_stranded_read_let_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strand_wait_r < 4'(STRAND_WAIT_MAX));
`endif

endmodule
