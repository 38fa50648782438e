// Proxy tags of one read direction: tag state, ready tag, completion checks and timeout.
module tnb_npt_tags
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS       = tnb_pkg::TAGS,
    parameter  int TAG_W      = tnb_pkg::TAG_W,
    parameter  int SHORT_TAGS = tnb_pkg::SHORT_TAGS,
    localparam int RELEASE_W  = (TAG_W > COST_W) ? TAG_W : COST_W
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_state_t i_far_cfg,
    input logic [TIMEOUT_US_W-1:0] i_timeout_us,
    output logic o_tag_ready,
    output logic [TAG_W-1:0] o_tag,
    input logic i_issue_valid,
    input npt_issue_t i_issue,
    input logic i_np_started,
    input logic [TAG_W-1:0] i_np_started_tag,
    output logic o_np_abandon,
    input logic i_cpl_valid,
    input tlp_hdr_t i_cpl_hdr,
    input logic [ARRIVAL_W-1:0] i_cpl_stamp,
    input logic i_cpl_beat_valid,
    input logic i_cpl_beat_last,
    input logic i_cpl_abort,
    output logic o_fill_valid,
    output logic [TAG_W-1:0] o_fill_tag,
    output logic [6:0] o_fill_dw,  // address bits 8:2 of the first DW
    output logic [6:0] o_fill_dws,  // DWs of the part, 1..64
    input logic i_part_written,
    input logic [TAG_W-1:0] i_part_written_tag,
    output logic o_unexp_valid,
    output tlp_hdr_t o_unexp_hdr,
    output logic o_desc_valid,
    output cpl_desc_t o_desc,
    input logic i_release_valid,
    input logic [RELEASE_W-1:0] i_release_tag,  // cost of an answer-only read
    input logic i_release_drop,
    input logic i_release_ans,
    input logic i_answer_started,
    input logic [TAG_W-1:0] i_answer_started_tag,
    input logic i_take,
    input logic [TAG_W-1:0] i_take_tag,
    input logic i_commit,
    input logic [TAG_W-1:0] i_commit_tag,
    input logic i_event,
    input logic i_near_fail,
    input logic i_far_fail,
    input logic i_far_link,
    output logic [TAGS-1:0][1:0] o_read_kind,
    output logic [TAGS-1:0] o_read_orphan,
    output logic [TAGS-1:0] o_read_stranded,
    output logic [TAGS-1:0] o_read_gen,
    output logic o_reads_idle,
    output logic o_far_pending,  // pieces sent for the far side's function are outstanding
    output logic o_cost_release_valid,
    output logic [COST_W-1:0] o_cost_release
);

  // STATES AND SIZES
  // A tag is free only in TAG_IDLE. TAG_DONE holds a piece whose data is in the buffer, or a
  // tag pinned for its read's answer once nothing more can arrive for it. TAG_DRAIN is a piece
  // whose last part is being written after its read ended.
  typedef enum logic [2:0] {
    TAG_IDLE    = 3'd0,
    TAG_ISSUED  = 3'd1,
    TAG_PARTIAL = 3'd2,
    TAG_ARRIVED = 3'd3,
    TAG_DONE    = 3'd4,
    TAG_ORPHAN  = 3'd5,
    TAG_QUAR    = 3'd6,
    TAG_DRAIN   = 3'd7
  } tag_state_e;

  localparam int EXPECT_W = 9;  // byte address inside the piece's 512-byte block
  localparam int BYTES_W = 10;  // 1..512
  localparam int COUNT_W = 13;  // byte counts up to 4,096
  localparam int FILL_DW_W = 7;
  localparam logic [WHEEL_W-1:0] TIMEOUT_SLOTS = 4'd9;
  localparam logic [LENGTH_W-1:0] CPL_LENGTH_MAX = LENGTH_W'(MAX_PAYLOAD_DW);
  localparam logic [COUNT_W-1:0] BYTE_COUNT_ZERO = 13'd4096;

  // HELPERS
  function automatic logic can_time_out(input tag_state_e state);
    return state inside {TAG_ISSUED, TAG_PARTIAL, TAG_ORPHAN};
  endfunction

  // Lowest set bit of a tag vector
  function automatic logic [TAG_W-1:0] first_set(input logic [TAGS-1:0] bits);
    logic [TAG_W-1:0] index;
    index = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (bits[t]) begin
        index = TAG_W'(t);
      end
    end
    return index;
  endfunction

  // TAG STATE
  tag_state_e tag_state_r[TAGS];
  tag_state_e tag_state_nxt[TAGS];
  logic [EXPECT_W-1:0] expect_r[TAGS];  // next byte the piece expects
  logic [EXPECT_W-1:0] expect_nxt[TAGS];
  logic [BYTES_W-1:0] bytes_r[TAGS];  // bytes the piece still expects
  logic [BYTES_W-1:0] bytes_nxt[TAGS];
  logic [TAG_W-1:0] head_r[TAGS];  // first piece of the piece's read
  logic [TAG_W-1:0] head_nxt[TAGS];
  logic [WHEEL_W-1:0] due_slot_r[TAGS];
  logic [WHEEL_W-1:0] due_slot_nxt[TAGS];
  logic [TAGS-1:0] armed_r;
  logic [TAGS-1:0] armed_nxt;
  logic [TAGS-1:0] own_r;  // issued since the far side's last function reset
  logic [TAGS-1:0] own_nxt;
  logic [TAGS-1:0] wheel_r;  // wheel of the stamp
  logic [TAGS-1:0] wheel_nxt;
  logic [TAGS-1:0] pin_r;  // held for the read's answer until released
  logic [TAGS-1:0] pin_nxt;
  logic [TAGS-1:0] mark_r;  // found due by the wheel, waiting for the find-first
  logic [TAGS-1:0] mark_nxt;

  // WHEELS
  // A piece is stamped on the active wheel and expires on the wheel it was stamped on. Its
  // quarantine is counted in ticks from the period of that wheel, so a quarantined tag does not
  // keep the wheel from taking a new period.
  localparam int TIMER_WHEELS = 2;
  localparam int EIGHTHS_W = TIMEOUT_US_W + 3;

  logic [TIMER_WHEELS-1:0]                wheel_busy;
  logic                                   wheel_active;
  logic [TIMER_WHEELS-1:0][  WHEEL_W-1:0] wheel_slot;
  logic [TIMER_WHEELS-1:0]                wheel_advance;
  logic                                   wheel_tick;
  logic [   EIGHTHS_W-1:0]                wheel_eighths;
  logic [TIMER_WHEELS-1:0][EIGHTHS_W-1:0] wheel_quar_until;
  logic [        TAGS-1:0]                timed_tags;  // can still expire

  if (EIGHTHS_W != EXPECT_W + BYTES_W) begin : g_bad_quarantine
    $error("tnb_npt_tags: the quarantine end must fit the expect and byte count flops");
  end

  tnb_npt_wheel u_wheel (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_timeout_us(i_timeout_us),
      .i_busy      (wheel_busy),
      .o_active    (wheel_active),
      .o_slot      (wheel_slot),
      .o_advance   (wheel_advance),
      .o_tick      (wheel_tick),
      .o_eighths   (wheel_eighths),
      .o_quar_until(wheel_quar_until)
  );

  always_comb begin
    wheel_busy = '0;
    for (int t = 0; t < TAGS; t++) begin
      timed_tags[t] = armed_r[t] && !(tag_state_r[t] inside {TAG_IDLE, TAG_DONE, TAG_QUAR});
      if (timed_tags[t]) begin
        wheel_busy[wheel_r[t]] = 1'b1;
      end
    end
  end

  // QUARANTINE END
  // A quarantined tag expects nothing, so its expect and byte count flops hold the tick at
  // which it comes back
  logic [TAGS-1:0] quar_over;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      quar_over[t] = wheel_tick && ({expect_r[t], bytes_r[t]} == wheel_eighths);
    end
  end

  // CONTAINMENT EVENT
  // A failed requester side orphans every read. A failed completer side alone gives every read
  // whose first completion was not yet chosen by the egress the synthesized response. A link down or hot reset of the
  // completer side also frees the outstanding tags, because no completion can follow it.
  logic event_near;
  logic event_far;
  logic event_link;

  assign event_near = i_event && i_near_fail;
  assign event_far  = i_event && i_far_fail && !i_near_fail;
  assign event_link = i_event && i_far_fail && i_far_link;

  // ISSUE
  // The read being issued is remembered by its first piece. When it ends early the egress is
  // told one cycle later, so a piece issued in that cycle is orphaned at once.
  logic             issuing_r;
  logic             issuing_nxt;
  logic [TAG_W-1:0] issue_head_r;
  logic [TAG_W-1:0] issue_head;
  logic             issue_orphan;
  logic             abandon_r;
  logic             abandon_nxt;

  assign issue_head   = i_issue.first ? o_tag : issue_head_r;
  assign issue_orphan = !i_issue.first && abandon_r;
  assign o_np_abandon = abandon_r;

  // COMPLETION CHECK
  // The header is checked against the tag's flops in the cycle it arrives, and the tag is
  // updated at the same edge. Its read is updated a cycle later through the head tag.
  tlp_dw0_t                    cpl_dw0;
  tlp_cpl_dw1_t                cpl_dw1;
  tlp_cpl_dw2_t                cpl_dw2;
  logic         [   TAG_W-1:0] cpl_tag;
  logic                        cpl_form_ok;
  logic                        cpl_rid_ok;
  logic                        cpl_data;
  logic                        cpl_error;
  logic         [ COUNT_W-1:0] cpl_byte_count;
  logic         [ COUNT_W-1:0] cpl_delivered;
  logic         [ COUNT_W-1:0] cpl_left;
  logic         [ COUNT_W-1:0] cpl_dws_needed;
  tag_state_e                  cpl_state;
  logic         [EXPECT_W-1:0] cpl_expect;
  logic         [EXPECT_W-1:0] cpl_expect_next;
  logic                        cpl_match;
  logic                        cpl_last;
  logic                        check_data;  // accepted CplD of a live piece
  logic                        check_error;  // accepted UR or CA of a live piece
  logic                        check_orphan;  // completion of an orphaned piece, dropped quietly
  logic                        check_unexp;

  always_comb begin
    cpl_dw0 = i_cpl_hdr[0];
    cpl_dw1 = i_cpl_hdr[1];
    cpl_dw2 = i_cpl_hdr[2];
    cpl_tag = cpl_dw2.tag[TAG_W-1:0];

    cpl_data = (cpl_dw0.fmt == FMT_3DW_DATA) && (cpl_dw0.kind == TYPE_CPL)
        && (cpl_dw1.status == CPL_SC) && (cpl_dw0.length != '0)
        && (cpl_dw0.length <= CPL_LENGTH_MAX);
    cpl_error = (cpl_dw0.fmt == FMT_3DW) && (cpl_dw0.kind == TYPE_CPL)
        && (cpl_dw1.status inside {CPL_UR, CPL_CA});
    cpl_form_ok = !cpl_dw0.tag9 && !cpl_dw0.tag8 && (cpl_dw2.tag[7:TAG_W] == '0)
        && (cpl_data || cpl_error);
    cpl_rid_ok = (cpl_dw2.requester_id == i_far_cfg.id);

    // A CplD delivers from its lower address to the end of its last DW or of the piece. One
    // that runs past the piece's last DW would write over lines of the slot, so it fails the
    // check like a wrong byte count.
    cpl_byte_count = (cpl_dw1.byte_count == '0) ? BYTE_COUNT_ZERO : COUNT_W'(cpl_dw1.byte_count);
    cpl_delivered = {1'b0, cpl_dw0.length, 2'b00} - COUNT_W'(cpl_dw2.lower_address[1:0]);
    cpl_left = (cpl_byte_count > cpl_delivered) ? cpl_byte_count - cpl_delivered : '0;
    cpl_dws_needed = (cpl_byte_count + COUNT_W'(cpl_dw2.lower_address[1:0]) + COUNT_W'(3)) >> 2;

    cpl_state = tag_state_r[cpl_tag];
    cpl_expect = expect_r[cpl_tag];
    cpl_expect_next = {cpl_expect[EXPECT_W-1:2] + cpl_dw0.length[EXPECT_W-3:0], 2'b00};
    cpl_match = cpl_error || ((cpl_dw2.lower_address == cpl_expect[6:0])
        && (cpl_byte_count == COUNT_W'(bytes_r[cpl_tag]))
        && (COUNT_W'(cpl_dw0.length) <= cpl_dws_needed));
    cpl_last = cpl_error || (cpl_left == '0);

    check_data = i_cpl_valid && cpl_form_ok && cpl_rid_ok && cpl_match && cpl_data
        && (cpl_state inside {TAG_ISSUED, TAG_PARTIAL});
    check_error = i_cpl_valid && cpl_form_ok && cpl_rid_ok && cpl_match && cpl_error
        && (cpl_state inside {TAG_ISSUED, TAG_PARTIAL});

    // An FLR of the far side resets its ID, so a late completion for an orphaned piece
    // still carries the old one and is dropped without the ID check
    check_orphan = i_cpl_valid && cpl_form_ok && cpl_match && (cpl_state == TAG_ORPHAN);
    check_unexp = i_cpl_valid && !(check_data || check_error || check_orphan);
  end

  // Check results for the buffer, the log and the read stage
  logic                     fill_valid_r;
  logic     [    TAG_W-1:0] fill_tag_r;
  logic     [FILL_DW_W-1:0] fill_dw_r;
  logic     [FILL_DW_W-1:0] fill_dws_r;
  logic                     unexp_valid_r;
  tlp_hdr_t                 unexp_hdr_r;
  logic                     checked_data_r;
  logic                     checked_error_r;
  answer_e                  checked_kind_r;
  logic                     checked_poisoned_r;
  logic     [ARRIVAL_W-1:0] checked_stamp_r;
  logic     [    TAG_W-1:0] checked_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r    <= 1'b0;
      unexp_valid_r   <= 1'b0;
      checked_data_r  <= 1'b0;
      checked_error_r <= 1'b0;
    end else begin
      fill_valid_r    <= check_data;
      unexp_valid_r   <= check_unexp;
      checked_data_r  <= check_data;
      checked_error_r <= check_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cpl_valid) begin
      fill_tag_r         <= cpl_tag;
      fill_dw_r          <= cpl_expect[EXPECT_W-1:2];
      fill_dws_r         <= FILL_DW_W'(cpl_dw0.length);
      unexp_hdr_r        <= i_cpl_hdr;
      checked_kind_r     <= (cpl_dw1.status == CPL_CA) ? ANSWER_CA : ANSWER_UR;
      checked_poisoned_r <= cpl_dw0.ep;
      checked_stamp_r    <= i_cpl_stamp;
      checked_head_r     <= head_r[cpl_tag];
    end
  end

  assign o_fill_valid  = fill_valid_r;
  assign o_fill_tag    = fill_tag_r;
  assign o_fill_dw     = fill_dw_r;
  assign o_fill_dws    = fill_dws_r;
  assign o_unexp_valid = unexp_valid_r;
  assign o_unexp_hdr   = unexp_hdr_r;

  // PART IN FLIGHT
  // An abort names no tag, so the tag of the accepted part whose beats are arriving is kept
  logic             part_open_r;
  logic [TAG_W-1:0] part_tag_r;
  logic             part_last_r;  // the part completes its piece
  logic             part_end;
  logic             abort;

  assign part_end = i_cpl_beat_valid && i_cpl_beat_last;
  assign abort    = i_cpl_abort && part_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_open_r <= 1'b0;
    end else if (i_cpl_valid) begin
      part_open_r <= check_data && !part_end;
    end else if (part_end || i_cpl_abort) begin
      part_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cpl_valid) begin
      part_tag_r  <= cpl_tag;
      part_last_r <= cpl_last;
    end
  end

  // PARTS BEING WRITTEN
  // The buffer reports every accepted part that ended with its last beat, in order. Only the
  // report of a piece's last part may end the piece, because an earlier part of the same piece
  // can still be in the write pipeline when the last one is checked.
  localparam int WRITING_DEPTH = 8;
  localparam int WRITING_COUNT_W = $clog2(WRITING_DEPTH + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             last;
  } writing_t;

  writing_t                       writing_push_entry;
  writing_t                       writing_head;
  logic                           writing_push;
  logic                           writing_valid;
  logic                           writing_full;
  logic     [WRITING_COUNT_W-1:0] writing_count;
  logic     [WRITING_COUNT_W-1:0] writing_free;
  logic                           written_last;

  always_comb begin
    writing_push = part_end && (i_cpl_valid ? check_data : part_open_r);
    writing_push_entry.tag = i_cpl_valid ? cpl_tag : part_tag_r;
    writing_push_entry.last = i_cpl_valid ? cpl_last : part_last_r;
  end

  tnb_fifo #(
      .WIDTH($bits(writing_t)),
      .DEPTH(WRITING_DEPTH)
  ) u_writing_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (writing_push),
      .i_data (writing_push_entry),
      .i_pop  (i_part_written),
      .o_valid(writing_valid),
      .o_data (writing_head),
      .o_full (writing_full),
      .o_count(writing_count),
      .o_free (writing_free)
  );

  assign written_last = i_part_written && writing_head.last;

  // PART WRITTEN
  logic             written_valid_r;
  logic [TAG_W-1:0] written_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_valid_r <= 1'b0;
    end else begin
      written_valid_r <= written_last && (tag_state_r[i_part_written_tag] == TAG_ARRIVED);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_part_written) begin
      written_head_r <= head_r[i_part_written_tag];
    end
  end

  // RELEASE
  logic                 release_valid_r;
  logic                 release_drop_r;
  logic                 release_ans_r;
  logic [RELEASE_W-1:0] release_tag_r;
  logic [    TAG_W-1:0] release_head_r;
  logic                 release_ok;
  logic                 release_last;
  logic                 release_pinned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= i_release_valid && !(event_near && i_release_ans);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release_valid) begin
      release_drop_r <= i_release_drop;
      release_ans_r  <= i_release_ans;
      release_tag_r  <= i_release_tag;
      release_head_r <= head_r[TAG_W'(i_release_tag)];
    end
  end

  // EXPIRY
  // The find-first takes one marked tag per cycle, and the tag is expired in the next cycle if
  // its state still allows it. The read of an expired piece ends a cycle after that.
  logic             expire_valid_r;
  logic [TAG_W-1:0] expire_tag_r;
  logic [ TAGS-1:0] expire_candidates;
  logic [ TAGS-1:0] expire_ends;
  logic             expired_valid_r;
  logic [TAG_W-1:0] expired_head_r;

  always_comb begin
    expire_candidates = mark_r;
    if (expire_valid_r) begin
      expire_candidates[expire_tag_r] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expire_valid_r  <= 1'b0;
      expired_valid_r <= 1'b0;
    end else begin
      expire_valid_r  <= (expire_candidates != '0);
      expired_valid_r <= (expire_ends != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    expire_tag_r <= first_set(expire_candidates);
    if (expire_valid_r) begin
      expired_head_r <= head_r[expire_tag_r];
    end
  end

  // READS
  // A read ends early through a far error status (a) or the expiry of one of its pieces (b),
  // and each ending compares its head against the head of every tag
  logic            end_a;
  logic            end_b;
  logic [TAGS-1:0] open_reads;
  logic [TAGS-1:0] answered_reads;
  logic            completing;
  logic [TAGS-1:0] synth_heads;
  logic [TAGS-1:0] live_after;

  tnb_npt_reads #(
      .TAGS (TAGS),
      .TAG_W(TAG_W)
  ) u_reads (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_open              (i_issue_valid && i_issue.first),
      .i_open_tag          (o_tag),
      .i_open_cost         (i_issue.cost),
      .i_add               (i_issue_valid && !i_issue.first),
      .i_add_head          (issue_head_r),
      .i_issue_last        (i_issue.last),
      .i_issue_ro          (i_issue.ro),
      .i_written           (written_valid_r),
      .i_written_head      (written_head_r),
      .i_checked_data      (checked_data_r),
      .i_checked_error     (checked_error_r),
      .i_checked_head      (checked_head_r),
      .i_checked_kind      (checked_kind_r),
      .i_checked_poisoned  (checked_poisoned_r),
      .i_checked_stamp     (checked_stamp_r),
      .i_expired           (expired_valid_r),
      .i_expired_head      (expired_head_r),
      .i_release           (release_valid_r && !release_ans_r),
      .i_release_head      (release_head_r),
      .i_release_drop      (release_drop_r),
      .i_ans_release       (release_valid_r && release_ans_r),
      .i_ans_cost          (COST_W'(release_tag_r)),
      .i_answer_started    (i_answer_started),
      .i_answer_started_tag(i_answer_started_tag),
      .i_take              (i_take),
      .i_take_tag          (i_take_tag),
      .i_commit            (i_commit),
      .i_commit_tag        (i_commit_tag),
      .i_event_near        (event_near),
      .i_event_far         (event_far),
      .o_completing        (completing),
      .o_synth_heads       (synth_heads),
      .o_live_after        (live_after),
      .o_read_kind         (o_read_kind),
      .o_read_orphan       (o_read_orphan),
      .o_read_stranded     (o_read_stranded),
      .o_read_gen          (o_read_gen),
      .o_idle              (o_reads_idle),
      .o_end_error         (end_a),
      .o_end_expired       (end_b),
      .o_release_ok        (release_ok),
      .o_release_last      (release_last),
      .o_release_pinned    (release_pinned),
      .o_open_reads        (open_reads),
      .o_answered_reads    (answered_reads),
      .o_desc_valid        (o_desc_valid),
      .o_desc              (o_desc),
      .o_cost_release_valid(o_cost_release_valid),
      .o_cost_release      (o_cost_release)
  );

  always_comb begin
    // An event ends the read being issued, also one whose first piece is issued in its cycle
    abandon_nxt = ((issuing_r && ((end_a && (checked_head_r == issue_head_r))
        || (end_b && (expired_head_r == issue_head_r))))
        || (i_event && (issuing_r || (i_issue_valid && i_issue.first))))
        && !(i_issue_valid && i_issue.last);

    issuing_nxt = issuing_r;
    if (abandon_nxt) begin
      issuing_nxt = 1'b0;
    end else if (i_issue_valid && !issue_orphan) begin
      issuing_nxt = !i_issue.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      abandon_r <= 1'b0;
    end else begin
      issuing_r <= issuing_nxt;
      abandon_r <= abandon_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid && i_issue.first) begin
      issue_head_r <= o_tag;
    end
  end

  // A far error accepted in the cycle the requester side fails has no read left to answer, so
  // its tag is freed with it unless the read already ended and holds a descriptor
  logic near_error_free;

  assign near_error_free = event_near && check_error && !live_after[head_r[cpl_tag]];

  // TAG NEXT STATE
  // Events on one tag apply in a fixed order: buffer write, issue, check, abort, end of its
  // read, release, expiry, end of quarantine, and last the timer start and the mark.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      tag_state_nxt[t] = tag_state_r[t];
      expect_nxt[t]    = expect_r[t];
      bytes_nxt[t]     = bytes_r[t];
      head_nxt[t]      = head_r[t];
      due_slot_nxt[t]  = due_slot_r[t];
      armed_nxt[t]     = armed_r[t];
      own_nxt[t]       = own_r[t];
      wheel_nxt[t]     = wheel_r[t];
      pin_nxt[t]       = pin_r[t];
      expire_ends[t]   = 1'b0;

      if (written_last && (i_part_written_tag == TAG_W'(t))) begin
        if (tag_state_nxt[t] == TAG_ARRIVED) begin
          tag_state_nxt[t] = TAG_DONE;
        end else if (tag_state_nxt[t] == TAG_DRAIN) begin
          tag_state_nxt[t] = pin_nxt[t] ? TAG_DONE : TAG_IDLE;
        end
      end

      if (i_issue_valid && (o_tag == TAG_W'(t))) begin
        tag_state_nxt[t] = issue_orphan ? TAG_ORPHAN : TAG_ISSUED;
        expect_nxt[t]    = {i_issue.piece_dw[8:7], i_issue.piece_la};
        bytes_nxt[t]     = i_issue.piece_bytes;
        head_nxt[t]      = issue_head;
        armed_nxt[t]     = 1'b0;
        own_nxt[t]       = 1'b1;
        pin_nxt[t]       = 1'b0;
      end

      if (cpl_tag == TAG_W'(t)) begin
        if (check_data || (check_orphan && cpl_data)) begin
          expect_nxt[t] = cpl_expect_next;
          bytes_nxt[t]  = BYTES_W'(cpl_left);
        end
        if (check_data) begin
          tag_state_nxt[t] = cpl_last ? TAG_ARRIVED : TAG_PARTIAL;
        end else if (check_error) begin
          tag_state_nxt[t] = TAG_DONE;
          pin_nxt[t]       = 1'b1;
        end else if (check_orphan && cpl_last) begin
          tag_state_nxt[t] = pin_nxt[t] ? TAG_DONE : TAG_IDLE;
        end
      end

      // The aborted part's data is not trusted, so the piece expects nothing more and waits
      // for its timeout
      if (abort && (part_tag_r == TAG_W'(t))) begin
        if (tag_state_nxt[t] inside {TAG_ARRIVED, TAG_PARTIAL}) begin
          tag_state_nxt[t] = TAG_PARTIAL;
          bytes_nxt[t]     = '0;
        end else if (tag_state_nxt[t] == TAG_DRAIN) begin
          tag_state_nxt[t] = pin_nxt[t] ? TAG_DONE : TAG_IDLE;
        end
      end

      // A whole read pins its tags until the emission lets them go
      if (completing && (head_nxt[t] == written_head_r) && (tag_state_nxt[t] == TAG_DONE)) begin
        pin_nxt[t] = 1'b1;
      end

      if ((end_a && (head_nxt[t] == checked_head_r)) || (end_b && (head_nxt[t] == expired_head_r)))
      begin
        if (TAG_W'(t) == head_nxt[t]) begin
          pin_nxt[t] = 1'b1;
        end
        if (tag_state_nxt[t] inside {TAG_ISSUED, TAG_PARTIAL}) begin
          tag_state_nxt[t] = TAG_ORPHAN;
        end else if (tag_state_nxt[t] == TAG_ARRIVED) begin
          tag_state_nxt[t] = TAG_DRAIN;
        end else if ((tag_state_nxt[t] == TAG_DONE) && !pin_nxt[t]) begin
          tag_state_nxt[t] = TAG_IDLE;
        end
      end

      if ((release_ok && (release_tag_r == RELEASE_W'(t)) && (release_head_r != TAG_W'(t)))
          || (release_last && (release_head_r == TAG_W'(t)))
          || (release_pinned && pin_nxt[t] && (head_nxt[t] == release_head_r))) begin
        pin_nxt[t] = 1'b0;
        if (tag_state_nxt[t] == TAG_DONE) begin
          tag_state_nxt[t] = TAG_IDLE;
        end
      end

      if (expire_valid_r && (expire_tag_r == TAG_W'(t)) && can_time_out(tag_state_nxt[t])) begin
        expire_ends[t]                = (tag_state_nxt[t] != TAG_ORPHAN);
        tag_state_nxt[t]              = TAG_QUAR;
        {expect_nxt[t], bytes_nxt[t]} = wheel_quar_until[wheel_r[t]];
      end

      // Every read still waiting for data ends here. A head tag pinned at the event is the head
      // of a read given the synthesized response. Unpinned tags that are done belong to reads
      // still waiting, so they are let go.
      if (near_error_free && (cpl_tag == TAG_W'(t))) begin
        pin_nxt[t]       = 1'b0;
        tag_state_nxt[t] = TAG_IDLE;
      end
      if (synth_heads[t]) begin
        pin_nxt[t] = 1'b1;
      end
      if (i_event && (i_near_fail || i_far_fail)) begin
        if (tag_state_nxt[t] inside {TAG_ISSUED, TAG_PARTIAL}) begin
          tag_state_nxt[t] = TAG_ORPHAN;
        end else if (tag_state_nxt[t] == TAG_ARRIVED) begin
          tag_state_nxt[t] = TAG_DRAIN;
        end else if ((tag_state_nxt[t] == TAG_DONE) && !pin_nxt[t]) begin
          tag_state_nxt[t] = TAG_IDLE;
        end
      end
      if (i_event && i_far_fail) begin
        own_nxt[t] = 1'b0;
      end
      if (event_link && (tag_state_nxt[t] inside {TAG_ORPHAN, TAG_QUAR})) begin
        tag_state_nxt[t] = pin_nxt[t] ? TAG_DONE : TAG_IDLE;
      end

      if (quar_over[t] && (tag_state_r[t] == TAG_QUAR) && (tag_state_nxt[t] == TAG_QUAR)) begin
        tag_state_nxt[t] = pin_nxt[t] ? TAG_DONE : TAG_IDLE;
      end

      if (i_np_started && (i_np_started_tag == TAG_W'(t)) && (tag_state_nxt[t] != TAG_IDLE)) begin
        armed_nxt[t]    = 1'b1;
        wheel_nxt[t]    = wheel_active;
        due_slot_nxt[t] = wheel_slot[wheel_active] + TIMEOUT_SLOTS;
      end

      // A mark lives only while its tag can still time out, so a reused tag never inherits one
      mark_nxt[t] = (mark_r[t] || (wheel_advance[wheel_r[t]] && armed_r[t]
          && (due_slot_r[t] == wheel_slot[wheel_r[t]] + 1'b1) && can_time_out(tag_state_r[t]))) &&
          can_time_out(tag_state_nxt[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        tag_state_r[t] <= TAG_IDLE;
      end
      armed_r <= '0;
      own_r   <= '0;
      pin_r   <= '0;
      mark_r  <= '0;
    end else begin
      tag_state_r <= tag_state_nxt;
      armed_r     <= armed_nxt;
      own_r       <= own_nxt;
      pin_r       <= pin_nxt;
      mark_r      <= mark_nxt;
    end
  end

  // PENDING ON THE FAR SIDE
  // A piece is pending for the far side's function from its start on TX until its last part is
  // written or it times out. A function reset of the far side ends it for the pieces issued
  // before it, which may still be held or even sent.
  logic [TAGS-1:0] pending_tags;
  logic            far_pending_r;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      pending_tags[t] = own_r[t] && armed_r[t]
          && (tag_state_r[t] inside {TAG_ISSUED, TAG_PARTIAL, TAG_ARRIVED, TAG_ORPHAN});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_pending_r <= 1'b0;
    end else begin
      far_pending_r <= (pending_tags != '0);
    end
  end

  assign o_far_pending = far_pending_r;

  always_ff @(posedge i_clk) begin
    expect_r   <= expect_nxt;
    bytes_r    <= bytes_nxt;
    head_r     <= head_nxt;
    due_slot_r <= due_slot_nxt;
    wheel_r    <= wheel_nxt;
  end

  // READY TAG
  // Picked a cycle ahead from the free tags, from SHORT_TAGS up only while the far side has
  // Extended Tag on. The pick without the shown tag runs beside the plain one, so the issue only
  // selects between them at the end of the cycle.
  logic [ TAGS-1:0] ready_free;
  logic [ TAGS-1:0] ready_others;
  logic             ready_valid_r;
  logic [TAG_W-1:0] ready_tag_r;

  // One bit wider, so that SHORT_TAGS may equal TAGS
  localparam logic [TAG_W:0] SHORT_LIMIT = (TAG_W + 1)'(SHORT_TAGS);

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      ready_free[t] = (tag_state_r[t] == TAG_IDLE) && (i_far_cfg.ext_tag || (t < SHORT_TAGS));
    end
    ready_others = ready_free;
    ready_others[o_tag] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_valid_r <= 1'b0;
      ready_tag_r   <= '0;
    end else if (i_issue_valid) begin
      ready_valid_r <= (ready_others != '0);
      ready_tag_r   <= first_set(ready_others);
    end else begin
      ready_valid_r <= (ready_free != '0);
      ready_tag_r   <= first_set(ready_free);
    end
  end

  assign o_tag       = ready_tag_r;
  assign o_tag_ready = ready_valid_r && (i_far_cfg.ext_tag || ({1'b0, ready_tag_r} < SHORT_LIMIT));

  // UNUSED BITS
  // The queue levels and the read vectors are read only by the assertions
  logic unused_bits;

  assign unused_bits = ^{
    i_far_cfg,
    i_issue,
    cpl_dw0,
    cpl_dw1,
    cpl_dw2,
    writing_valid,
    writing_full,
    writing_count,
    writing_free,
    open_reads,
    answered_reads,
    live_after
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TAGS-1:0] idle_tags;
  logic [TAGS-1:0] timing_tags;
  int              answered_count;  // reads whose descriptor is due or queued
  int              held_count;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      idle_tags[t]   = (tag_state_r[t] == TAG_IDLE);
      timing_tags[t] = can_time_out(tag_state_r[t]);
    end
    answered_count = $countones(answered_reads);
    held_count     = TAGS - $countones(idle_tags);
  end

  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> o_tag_ready);

  a_issue_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> tag_state_r[o_tag] == TAG_IDLE);

  a_issue_first_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && i_issue.first |-> !issuing_r);

  a_issue_next_piece :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && !i_issue.first |-> issuing_r || abandon_r);

  a_ready_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_ready |-> tag_state_r[o_tag] == TAG_IDLE);

  a_ready_short_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tag_ready && !i_far_cfg.ext_tag |-> {1'b0, o_tag} < SHORT_LIMIT);

  a_abandon_partly_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_np_abandon |-> $past(
      issuing_r || (i_issue_valid && i_issue.first)
  ));

  a_started_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_np_started |-> tag_state_r[i_np_started_tag] != TAG_IDLE && !armed_r[i_np_started_tag]);

  a_accept_held_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_data || check_error || check_orphan |-> cpl_state != TAG_IDLE);

  a_fill_inside_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid |-> o_fill_dws != '0 && (8'(o_fill_dw) + 8'(o_fill_dws) <= 8'd128));

  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_abort |-> !i_cpl_valid && !i_cpl_beat_valid);

  a_part_written_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_part_written |-> writing_valid && writing_head.tag == i_part_written_tag);

  a_head_held_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_reads & idle_tags) == '0);

  a_descriptors_hold_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answered_count <= held_count);

  a_release_held_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && !i_release_ans |-> tag_state_r[TAG_W'(i_release_tag)] != TAG_IDLE);

  // Containment
  a_event_names_a_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> i_near_fail || i_far_fail);

  a_no_free_on_release_of_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_ok |-> tag_state_r[TAG_W'(release_tag_r)] != TAG_IDLE);

  // A tag held for an answer stays held while its read is open, because the descriptor names it
  a_descriptor_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (answered_reads & idle_tags) == '0);

  a_no_pin_on_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pin_r & idle_tags) == '0);

  a_event_after_link_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_link |=> (timing_tags & ~pin_r) == '0);

  a_release_without_data_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_pinned |-> release_tag_r == RELEASE_W'(release_head_r));

  a_marks_can_time_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mark_r & ~timing_tags) == '0);
`endif

endmodule
