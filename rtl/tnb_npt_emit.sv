// Emission of the tag tracker, turning eligible answer descriptors into completions for the requester.
module tnb_npt_emit
  import tnb_pkg::*;
  import tnb_npt_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS        = tnb_pkg::TAGS,
    parameter  int TAG_W       = tnb_pkg::TAG_W,
    parameter  int PLD_DEPTH   = 8,
    localparam int RELEASE_W   = (TAG_W > COST_W) ? TAG_W : COST_W,
    localparam int PLD_COUNT_W = $clog2(PLD_DEPTH + 1)
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_state_t i_near_cfg,
    input logic i_all_ones,
    input logic i_issue_valid,
    input npt_issue_t i_issue,
    input logic [TAG_W-1:0] i_issue_tag,
    input logic i_head_valid,
    input cpl_desc_t i_head,
    output logic o_head_pop,
    input logic i_ans_valid,
    input np_desc_t i_ans_desc,
    output logic o_ans_pop,
    input logic [TAGS-1:0][1:0] i_read_kind,
    input logic [TAGS-1:0] i_read_orphan,
    input logic [TAGS-1:0] i_read_stranded,  // orphaned after its take
    input logic [TAGS-1:0] i_read_gen,
    input logic i_event_near,  // requester side failed
    input logic i_event_far,  // completer side failed, generations move
    input logic i_event_cut,  // requester side failed by link
    output logic o_take,  // answer taken for the read
    output logic [TAG_W-1:0] o_take_tag,
    output logic o_commit,  // first completion chosen, answer kind fixed
    output logic [TAG_W-1:0] o_commit_tag,
    // payload side, one command per completion
    output logic o_cmd_valid,
    output seq_cmd_t o_cmd,
    output logic o_cmd_hold,  // load no further command
    input logic i_cmd_pop,
    input logic i_seq_busy,
    input logic i_data_idle,
    input logic [TAG_W-1:0] i_link_tag,
    output logic [TAG_W-1:0] o_link_next,
    output logic [SLOT_W-1:0] o_link_last_line,
    input logic i_tag_done,
    input logic i_head_done,
    input logic [TAG_W-1:0] i_done_tag,
    input logic [RING_W-1:0] i_done_slot,
    input logic i_cpl_done,
    input logic i_cpl_done_beats,
    input logic i_pld_valid,
    output logic o_pld_pop,  // popped by the egress or dropped here
    input logic [PLD_COUNT_W-1:0] i_pld_count,
    output logic o_release_valid,
    output logic [RELEASE_W-1:0] o_release_tag,  // cost of an answer-only read
    output logic o_release_drop,  // orphaned read, no answer
    output logic o_release_ans,
    output logic o_answer_started,
    output logic [TAG_W-1:0] o_answer_started_tag,
    output logic o_fcpl_valid,
    output tlp_hdr_t o_fcpl_hdr,
    output logic [BEATS_W-1:0] o_fcpl_beats,
    output logic [BEAT_DW-1:0] o_fcpl_last_dw,  // valid DWs of the last payload beat
    input logic i_fcpl_pop,
    input logic i_fcpl_pld_pop,
    input logic i_fcpl_chosen,
    input logic i_fcpl_started,
    output logic o_fcpl_recall,
    input logic i_fcpl_flush,  // the requester side's egress drops its staged completions
    output logic o_idle
);

  localparam int CONTEXT_W = 64;
  localparam int CMD_DEPTH = 2;
  localparam int HDR_DEPTH = 8;
  localparam int HDR_COUNT_W = $clog2(HDR_DEPTH + 1);
  localparam int OWED_W = PLD_COUNT_W + 1;

  localparam int CMD_W = $bits(seq_cmd_t);
  localparam int HDR_ENTRY_W = $bits(hdr_entry_t);

  // ISSUE
  // The issue is registered before the context row and the links are written. A
  // descriptor for the tag can only follow after the piece's completions, long after.
  logic                  issue_valid_r;
  logic     [ TAG_W-1:0] issue_tag_r;
  logic                  issue_first_r;
  logic     [       6:0] issue_dw_r;  // piece address bits 8:2
  logic     [       6:0] issue_dws_r;  // piece DWs modulo 128
  context_t              issue_context_r;
  logic     [ TAG_W-1:0] prev_tag_r;  // tag of the last piece issued
  logic     [SLOT_W-1:0] issue_last_line;

  // Only the read fields and the piece position are kept
  logic                  unused_issue;

  assign unused_issue = ^{i_issue.last, i_issue.piece_dw[11:9], i_issue.piece_dws[7],
                          i_issue.piece_la, i_issue.piece_bytes, i_issue.cost};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      prev_tag_r    <= '0;
    end else begin
      issue_valid_r <= i_issue_valid;
      if (issue_valid_r) begin
        prev_tag_r <= issue_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      issue_tag_r                  <= i_issue_tag;
      issue_first_r                <= i_issue.first;
      issue_dw_r                   <= i_issue.piece_dw[8:2];
      issue_dws_r                  <= i_issue.piece_dws[6:0];
      issue_context_r.requester_id <= i_issue.requester_id;
      issue_context_r.tag          <= i_issue.tag;
      issue_context_r.tc           <= i_issue.tc;
      issue_context_r.ido          <= i_issue.ido;
      issue_context_r.ro           <= i_issue.ro;
      issue_context_r.ns           <= i_issue.ns;
      issue_context_r.read_addr    <= i_issue.read_addr;
      issue_context_r.read_bytes   <= i_issue.read_bytes;
    end
  end

  // Line of the piece's last DW, computed modulo 128 DWs, which is exact inside its slot
  assign issue_last_line = SLOT_W'((issue_dw_r + issue_dws_r - 7'd1) >> LANE_W);

  // LINKS
  // Per tag, the tag of the next piece of its read and the last line of the piece in
  // its slot. Both sit in flops so that the line walk steps to the next piece without
  // a RAM read.
  logic [ TAG_W-1:0] link_next_r     [TAGS];
  logic [SLOT_W-1:0] link_last_line_r[TAGS];

  always_ff @(posedge i_clk) begin
    if (issue_valid_r) begin
      link_last_line_r[issue_tag_r] <= issue_last_line;
      if (!issue_first_r) begin
        link_next_r[prev_tag_r] <= issue_tag_r;
      end
    end
  end

  // CONTEXT RAM
  logic                     context_ren;
  logic     [    TAG_W-1:0] context_raddr;
  logic     [CONTEXT_W-1:0] context_rdata;
  context_t                 context_row;

  tnb_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(CONTEXT_W)
  ) u_context (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && issue_valid_r),
      .i_waddr(issue_tag_r),
      .i_wdata(CONTEXT_W'(issue_context_r)),
      .i_ren  (context_ren),
      .i_raddr(context_raddr),
      .o_rdata(context_rdata)
  );

  assign context_row = context_t'(context_rdata[$bits(context_t)-1:0]);

  // Spare bits of the context row
  logic unused_context;

  assign unused_context = ^context_rdata[CONTEXT_W-1:$bits(context_t)];

  // TAKE AND READ SPLIT
  logic                  take_move;
  logic                  take_drop;
  logic  [    TAG_W-1:0] take_head;
  logic                  take_valid;
  logic                  push_ans;
  logic  [RELEASE_W-1:0] push_value;
  logic                  push_gen;
  logic                  head_room;
  logic                  release_free;
  logic  [   RING_W-1:0] push_slot;
  logic                  discard_r;
  logic                  cpl_take;
  logic                  plan_move;
  read_t                 plan_read;
  logic  [   ADDR_W-1:0] plan_addr;
  logic                  plan_first;
  logic                  plan_last;
  logic                  read_valid;

  tnb_npt_emit_take #(
      .TAGS (TAGS),
      .TAG_W(TAG_W)
  ) u_take (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_near_cfg      (i_near_cfg),
      .i_all_ones      (i_all_ones),
      .i_head_valid    (i_head_valid),
      .i_head          (i_head),
      .o_head_pop      (o_head_pop),
      .i_ans_valid     (i_ans_valid),
      .i_ans_desc      (i_ans_desc),
      .o_ans_pop       (o_ans_pop),
      .o_context_ren   (context_ren),
      .o_context_raddr (context_raddr),
      .i_context_row   (context_row),
      .i_head_last_line(link_last_line_r[take_head]),
      .i_head_next     (link_next_r[take_head]),
      .i_read_kind     (i_read_kind),
      .i_read_orphan   (i_read_orphan),
      .i_read_gen      (i_read_gen),
      .i_event_near    (i_event_near),
      .i_discard       (discard_r),
      .o_take          (o_take),
      .o_take_tag      (take_head),
      .o_take_valid    (take_valid),
      .o_push          (take_move),
      .o_push_ans      (push_ans),
      .o_push_value    (push_value),
      .o_push_gen      (push_gen),
      .i_push_slot     (push_slot),
      .i_head_room     (head_room),
      .o_drop          (take_drop),
      .i_release_free  (release_free),
      .i_cpl_take      (cpl_take),
      .o_plan_move     (plan_move),
      .o_read          (plan_read),
      .o_plan_addr     (plan_addr),
      .o_plan_first    (plan_first),
      .o_plan_last     (plan_last),
      .o_read_valid    (read_valid)
  );

  assign o_take_tag = take_head;

  // COMPLETION
  logic       cpl_valid;
  logic       cpl_push;
  logic       hdr_full;
  logic       cmd_full;
  hdr_entry_t hdr_in;
  seq_cmd_t   cmd_in;

  tnb_npt_emit_cpl u_cpl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_plan_move (plan_move),
      .i_read      (plan_read),
      .i_plan_addr (plan_addr),
      .i_plan_first(plan_first),
      .i_plan_last (plan_last),
      .i_event_near(i_event_near),
      .i_hdr_full  (hdr_full),
      .i_cmd_full  (cmd_full),
      .o_take      (cpl_take),
      .o_push      (cpl_push),
      .o_valid     (cpl_valid),
      .o_hdr       (hdr_in),
      .o_cmd       (cmd_in)
  );

  // HEADER AND COMMAND FIFOS
  // A header waits in its FIFO until its last payload beat is in the payload FIFO.
  logic                                 hdr_valid;
  logic       [        HDR_ENTRY_W-1:0] hdr_data;
  hdr_entry_t                           hdr_head;
  logic       [        HDR_COUNT_W-1:0] hdr_count;
  logic       [        HDR_COUNT_W-1:0] hdr_free;
  logic                                 cmd_valid;
  logic       [              CMD_W-1:0] cmd_data;
  seq_cmd_t                             cmd_head;
  logic                                 cmd_drop;
  logic                                 hdr_drop_full;
  logic                                 hdr_drop_empty;
  logic                                 hdr_recall;
  logic                                 ready_pop;
  logic       [$clog2(CMD_DEPTH+1)-1:0] cmd_count;
  logic       [$clog2(CMD_DEPTH+1)-1:0] cmd_free;

  // The header FIFO keeps its own entries, so the entry behind the head can be read too
  localparam int HDR_PTR_W = $clog2(HDR_DEPTH);

  logic       [HDR_ENTRY_W-1:0] hdr_entry_r    [HDR_DEPTH];
  logic       [  HDR_PTR_W-1:0] hdr_wr_ptr;
  logic       [  HDR_PTR_W-1:0] hdr_rd_ptr;
  logic       [  HDR_PTR_W-1:0] hdr_second_ptr;
  logic                         hdr_pop;
  hdr_entry_t                   hdr_second;

  assign hdr_pop = ready_pop || hdr_drop_empty;

  always_ff @(posedge i_clk) begin
    if (cpl_push) begin
      hdr_entry_r[hdr_wr_ptr] <= hdr_in;
    end
  end

  tnb_fifo_ptr #(
      .DEPTH(HDR_DEPTH)
  ) u_hdr_ptr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (cpl_push),
      .i_pop   (hdr_pop),
      .o_wr_ptr(hdr_wr_ptr),
      .o_rd_ptr(hdr_rd_ptr),
      .o_count (hdr_count)
  );

  assign hdr_second_ptr = (hdr_rd_ptr == HDR_PTR_W'(HDR_DEPTH - 1)) ? '0 : hdr_rd_ptr + 1'b1;
  assign hdr_valid = (hdr_count != '0);
  assign hdr_data = hdr_entry_r[hdr_rd_ptr];
  assign hdr_second = hdr_entry_t'(hdr_entry_r[hdr_second_ptr]);
  assign hdr_full = (hdr_count == HDR_COUNT_W'(HDR_DEPTH));
  assign hdr_free = HDR_COUNT_W'(HDR_DEPTH) - hdr_count;

  // Only the recall check reads the entry behind the head
  logic unused_hdr_second;

  assign unused_hdr_second = ^{hdr_second.hdr, hdr_second.beats, hdr_second.last_dw,
                               hdr_second.first, hdr_second.slot};

  tnb_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cpl_push),
      .i_data (cmd_in),
      .i_pop  (i_cmd_pop || cmd_drop),
      .o_valid(cmd_valid),
      .o_data (cmd_data),
      .o_full (cmd_full),
      .o_count(cmd_count),
      .o_free (cmd_free)
  );

  assign hdr_head = hdr_entry_t'(hdr_data);
  assign cmd_head = seq_cmd_t'(cmd_data);

  // PAYLOAD SIDE
  // The line walk reads the links of the piece after the current one
  logic pld_drop;

  assign o_cmd_valid      = cmd_valid;
  assign o_cmd            = cmd_head;
  assign o_cmd_hold       = discard_r || i_event_near;
  assign o_link_next      = link_next_r[i_link_tag];
  assign o_link_last_line = link_last_line_r[i_link_tag];
  assign o_pld_pop        = i_fcpl_pld_pop || pld_drop;

  // SHOWN HEADERS
  // One flag per header whose payload is complete, pushed in the cycle its last beat is pushed.
  // The flag is clear for a completion of a recalled answer that the walk skipped, so the header
  // is dropped without beats.
  logic                   ready_valid;
  logic                   ready_beats;
  logic                   ready_full;
  logic [HDR_COUNT_W-1:0] ready_count;
  logic [HDR_COUNT_W-1:0] ready_free;
  logic                   hdr_stale;
  logic                   hdr_shown;
  logic [     OWED_W-1:0] drop_beats_r;  // beats of dropped headers still in the payload FIFO
  logic [     OWED_W-1:0] head_beats;  // beats of the head header in the payload FIFO

  tnb_fifo #(
      .WIDTH(1),
      .DEPTH(HDR_DEPTH)
  ) u_ready_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_cpl_done),
      .i_data (i_cpl_done_beats),
      .i_pop  (ready_pop),
      .o_valid(ready_valid),
      .o_data (ready_beats),
      .o_full (ready_full),
      .o_count(ready_count),
      .o_free (ready_free)
  );

  // STALE HEAD
  // The recall check of the head is registered. It is computed for the head of the next cycle,
  // from the current head, the entry behind it or the header being pushed, and the pop picks
  // one. A generation moves only in the cycle after a far-side event, and in that cycle the flag
  // is old, so the head is neither shown nor recalled.
  logic hdr_stale_r;
  logic hdr_stale_nxt;
  logic gen_moved_r;
  logic head_stale;
  logic second_stale;
  logic push_stale;

  assign head_stale = stale(
      i_read_gen[TAG_W'(hdr_head.head_tag)], hdr_head.answer_only, hdr_head.gen
  );
  assign second_stale = stale(
      i_read_gen[TAG_W'(hdr_second.head_tag)], hdr_second.answer_only, hdr_second.gen
  );
  assign push_stale = stale(i_read_gen[TAG_W'(hdr_in.head_tag)], hdr_in.answer_only, hdr_in.gen);

  always_comb begin
    if (hdr_valid && !hdr_pop) begin
      hdr_stale_nxt = head_stale;
    end else if (hdr_valid && (hdr_count != HDR_COUNT_W'(1))) begin
      hdr_stale_nxt = second_stale;
    end else begin
      hdr_stale_nxt = push_stale;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_stale_r <= 1'b0;
      gen_moved_r <= 1'b0;
    end else begin
      hdr_stale_r <= hdr_stale_nxt;
      gen_moved_r <= i_event_far;
    end
  end

  assign hdr_stale      = hdr_stale_r || gen_moved_r;
  assign hdr_recall     = ready_valid && hdr_stale_r && !gen_moved_r && !discard_r && !i_event_near;
  assign ready_pop      = i_fcpl_pop || hdr_drop_full || hdr_recall;
  assign head_beats     = ready_beats ? OWED_W'(hdr_head.beats) : '0;

  // A header behind dropped beats waits until they are popped, so the egress never takes them
  assign hdr_shown      = ready_valid && !hdr_stale && (drop_beats_r == '0) && !discard_r;

  // An egress that is flushing would drop the header, and its answer would never start
  assign o_fcpl_valid   = hdr_shown && !i_event_near && !i_fcpl_flush;
  assign o_fcpl_hdr     = {32'h0, hdr_head.hdr};
  assign o_fcpl_beats   = hdr_head.beats;
  assign o_fcpl_last_dw = hdr_head.last_dw;

  // HEADS AND RELEASES
  logic heads_egress_empty;
  logic ring_empty;

  tnb_npt_emit_heads #(
      .TAGS (TAGS),
      .TAG_W(TAG_W),
      .HEADS(HEADS)
  ) u_heads (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_push              (take_move),
      .i_push_ans          (push_ans),
      .i_push_value        (push_value),
      .i_push_gen          (push_gen),
      .o_push_slot         (push_slot),
      .o_room              (head_room),
      .i_tag_done          (i_tag_done),
      .i_head_done         (i_head_done),
      .i_done_tag          (i_done_tag),
      .i_done_slot         (i_done_slot),
      .i_data_idle         (i_data_idle),
      .i_fcpl_pop          (i_fcpl_pop),
      .i_pop_first         (hdr_head.first),
      .i_pop_ans           (hdr_head.answer_only),
      .i_pop_gen           (hdr_head.gen),
      .i_pop_slot          (hdr_head.slot),
      .i_pop_tag           (TAG_W'(hdr_head.head_tag)),
      .i_fcpl_chosen       (i_fcpl_chosen),
      .i_fcpl_started      (i_fcpl_started),
      .o_fcpl_recall       (o_fcpl_recall),
      .i_fcpl_flush        (i_fcpl_flush),
      .o_egress_empty      (heads_egress_empty),
      .i_take_drop         (take_drop),
      .i_take_drop_tag     (take_head),
      .o_release_free      (release_free),
      .i_read_gen          (i_read_gen),
      .i_read_orphan       (i_read_orphan),
      .i_read_stranded     (i_read_stranded),
      .i_discard           (discard_r),
      .i_event_near        (i_event_near),
      .i_event_cut         (i_event_cut),
      .o_ring_empty        (ring_empty),
      .o_commit            (o_commit),
      .o_commit_tag        (o_commit_tag),
      .o_answer_started    (o_answer_started),
      .o_answer_started_tag(o_answer_started_tag),
      .o_release_valid     (o_release_valid),
      .o_release_tag       (o_release_tag),
      .o_release_drop      (o_release_drop),
      .o_release_ans       (o_release_ans)
  );

  // DISCARD
  // From a failure of the requester side, only the TLP being written into the payload FIFO is
  // finished. Every header not yet popped is dropped here with its beats, after the beats the
  // egress owes for headers it has popped, which it drops and pops itself. Headers of a recalled
  // answer are dropped the same way.
  logic [OWED_W-1:0] owed_r;  // beats of popped headers still in the payload FIFO
  logic              discard_done;

  assign hdr_drop_full = discard_r && ready_valid;
  assign hdr_drop_empty = discard_r && !ready_valid && hdr_valid && i_data_idle;
  assign cmd_drop = discard_r && cmd_valid && !i_seq_busy;
  assign pld_drop = (drop_beats_r != '0) && (owed_r == '0);
  assign discard_done = !read_valid && !cpl_valid && !cmd_valid && !hdr_valid && i_data_idle
      && !i_pld_valid && heads_egress_empty && ring_empty && (drop_beats_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r    <= 1'b0;
      owed_r       <= '0;
      drop_beats_r <= '0;
    end else begin
      if (i_event_near) begin
        discard_r <= 1'b1;
      end else if (discard_done) begin
        discard_r <= 1'b0;
      end
      owed_r <= owed_r + (i_fcpl_pop ? OWED_W'(hdr_head.beats) : '0) - OWED_W'(i_fcpl_pld_pop);
      drop_beats_r <= drop_beats_r + ((hdr_drop_full || hdr_recall) ? head_beats : '0)
          - OWED_W'(pld_drop);
    end
  end

  assign o_idle = !take_valid && !read_valid && !cpl_valid && !cmd_valid && !hdr_valid
      && i_data_idle && !i_pld_valid && heads_egress_empty && ring_empty && !discard_r
      && (drop_beats_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [OWED_W-1:0] owed_beats_now;

  assign owed_beats_now = owed_r + (i_fcpl_pop ? OWED_W'(hdr_head.beats) : '0);

  // Issue inputs
  a_issue_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !$isunknown(
      {i_issue_tag, i_issue.first}
  ));

  // FIFOs and the output handshake
  a_shown_with_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fcpl_valid |-> OWED_W'(i_pld_count) >= owed_r + OWED_W'(hdr_head.beats));

  a_ready_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_count <= hdr_count && hdr_count + hdr_free == HDR_COUNT_W'(HDR_DEPTH)
    && ready_count + ready_free == HDR_COUNT_W'(HDR_DEPTH));

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_done |-> !ready_full || ready_pop);

  // A completion whose beats were skipped is never shown
  a_skipped_not_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_valid && !ready_beats && hdr_head.beats != '0 |-> !o_fcpl_valid);

  a_shown_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fcpl_valid |-> hdr_valid);

  a_fcpl_pop_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fcpl_pop |-> o_fcpl_valid);

  a_fcpl_pld_pop_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fcpl_pld_pop |-> owed_beats_now != '0);

  // A recalled answer's header is never popped by the egress
  a_no_stale_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fcpl_pop |-> !head_stale);

  a_stale_flag_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_valid && !gen_moved_r |-> hdr_stale_r == head_stale);

  // Containment
  // The requester side is in function reset from its event on. Ord offers none of its answers
  // then, and the heads of its reads are all orphaned, so nothing is taken to wait for the reset
  // to end.
  a_flush_on_near_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_near |-> i_fcpl_flush);

  a_no_answer_pop_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ans_pop |-> !i_fcpl_flush);

  a_no_take_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_move |-> !i_fcpl_flush);

  a_nothing_shown_in_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_r |-> !o_fcpl_valid && !take_move);

  a_drop_beats_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owed_r + drop_beats_r <= OWED_W'(i_pld_count));

  a_no_egress_pop_of_dropped_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pld_drop && i_fcpl_pld_pop));

  a_fifo_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_count + cmd_free == 2'(CMD_DEPTH));
`endif

endmodule
