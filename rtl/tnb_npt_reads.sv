// Read state of the tag tracker, kept under the tag of each read's first piece, and its descriptors.
module tnb_npt_reads
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter int TAGS  = tnb_pkg::TAGS,
    parameter int TAG_W = tnb_pkg::TAG_W
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,  // first piece issued
    input logic [TAG_W-1:0] i_open_tag,
    input logic [COST_W-1:0] i_open_cost,
    input logic i_add,  // later piece issued
    input logic [TAG_W-1:0] i_add_head,
    input logic i_issue_last,
    input logic i_issue_ro,
    input logic i_written,  // a piece's last part written
    input logic [TAG_W-1:0] i_written_head,
    input logic i_checked_data,  // accepted CplD, a cycle on
    input logic i_checked_error,  // accepted UR or CA
    input logic [TAG_W-1:0] i_checked_head,
    input answer_e i_checked_kind,
    input logic i_checked_poisoned,
    input logic [ARRIVAL_W-1:0] i_checked_stamp,
    input logic i_expired,  // piece expired a cycle ago
    input logic [TAG_W-1:0] i_expired_head,
    input logic i_release,  // tag released a cycle ago
    input logic [TAG_W-1:0] i_release_head,
    input logic i_release_drop,  // the read was orphaned, no answer
    input logic i_ans_release,  // an answer-only read has started
    input logic [COST_W-1:0] i_ans_cost,
    input logic i_answer_started,
    input logic [TAG_W-1:0] i_answer_started_tag,
    input logic i_take,  // answer taken by the emission
    input logic [TAG_W-1:0] i_take_tag,
    input logic i_commit,  // first completion chosen by the egress
    input logic [TAG_W-1:0] i_commit_tag,
    input logic i_event_near,  // requester side failed
    input logic i_event_far,  // only the completer side failed
    output logic o_completing,  // read of i_written_head is whole
    output logic [TAGS-1:0] o_synth_heads,  // reads given ANSWER_SYNTH now
    output logic [TAGS-1:0] o_live_after,  // reads open after this cycle
    output logic [TAGS-1:0][1:0] o_read_kind,
    output logic [TAGS-1:0] o_read_orphan,
    output logic [TAGS-1:0] o_read_stranded,  // orphaned after the emission took it
    output logic [TAGS-1:0] o_read_gen,  // answer generation, moved on by a recall
    output logic o_idle,
    output logic o_end_error,  // read of i_checked_head ends
    output logic o_end_expired,  // read of i_expired_head ends
    output logic o_release_ok,
    output logic o_release_last,  // frees a data answer's head
    output logic o_release_pinned,  // frees the pinned tags
    output logic [TAGS-1:0] o_open_reads,
    output logic [TAGS-1:0] o_answered_reads,
    output logic o_desc_valid,
    output cpl_desc_t o_desc,
    output logic o_cost_release_valid,  // a read was let go, with its cost
    output logic [COST_W-1:0] o_cost_release
);

  // STATES AND SIZES
  typedef enum logic [1:0] {
    READ_FREE   = 2'd0,
    READ_WAIT   = 2'd1,
    READ_DUE    = 2'd2,  // answer decided, descriptor not pushed yet
    READ_QUEUED = 2'd3   // descriptor pushed, tags held until released
  } read_state_e;

  localparam int PIECES_W = 6;  // a 4 KB read is at most 33 pieces
  localparam logic [PIECES_W-1:0] PIECES_ONE = 6'd1;

  // Lowest set bit of a read vector
  function automatic logic [TAG_W-1:0] first_set(input logic [TAGS-1:0] bits);
    logic [TAG_W-1:0] index;
    index = '0;
    for (int r = TAGS - 1; r >= 0; r--) begin
      if (bits[r]) begin
        index = TAG_W'(r);
      end
    end
    return index;
  endfunction

  // READ STATE
  read_state_e read_state_r[TAGS];
  read_state_e read_state_nxt[TAGS];
  answer_e read_kind_r[TAGS];
  answer_e read_kind_nxt[TAGS];
  logic [PIECES_W-1:0] read_open_r[TAGS];  // pieces issued and not yet written
  logic [PIECES_W-1:0] read_open_nxt[TAGS];
  logic [PIECES_W-1:0] read_held_r[TAGS];  // pieces not yet released
  logic [PIECES_W-1:0] read_held_nxt[TAGS];
  logic [ARRIVAL_W-1:0] read_stamp_r[TAGS];  // stamp of the latest accepted part
  logic [ARRIVAL_W-1:0] read_stamp_nxt[TAGS];
  logic [TAGS-1:0] read_issued_r;  // last piece issued
  logic [TAGS-1:0] read_issued_nxt;
  logic [TAGS-1:0] read_poisoned_r;
  logic [TAGS-1:0] read_poisoned_nxt;
  logic [TAGS-1:0] read_ro_r;
  logic [TAGS-1:0] read_ro_nxt;
  logic [TAGS-1:0] read_started_r;  // first completion taken by the near TX
  logic [TAGS-1:0] read_started_nxt;
  logic [TAGS-1:0] read_taken_r;  // answer taken by the emission
  logic [TAGS-1:0] read_taken_nxt;
  logic [TAGS-1:0] read_committed_r;  // first completion chosen, kind final
  logic [TAGS-1:0] read_committed_nxt;
  logic [TAGS-1:0] read_gen_r;
  logic [TAGS-1:0] read_gen_nxt;
  logic [TAGS-1:0] recall;  // taken answer withdrawn by the event
  logic [TAGS-1:0] read_orphan_r;  // requester side failed, popped without an answer
  logic [TAGS-1:0] read_orphan_nxt;

  // ENDINGS AND RELEASES
  // The data of the last piece and the check come first, so an expiry of a read ended in the
  // same cycle is dropped. A data answer frees its head tag with its last release, so a head
  // tag is never reused while tags that name it are still held.
  logic completing;

  always_comb begin
    completing = i_written && (read_state_r[i_written_head] == READ_WAIT)
        && read_issued_r[i_written_head] && (read_open_r[i_written_head] == PIECES_ONE);
    o_end_error = i_checked_error && (read_state_r[i_checked_head] == READ_WAIT);
    o_end_expired = i_expired && (read_state_r[i_expired_head] == READ_WAIT)
        && !(o_end_error && (i_checked_head == i_expired_head));

    o_release_ok = i_release && (read_state_r[i_release_head] == READ_QUEUED);
    o_release_last = o_release_ok && !i_release_drop
        && (read_kind_r[i_release_head] == ANSWER_DATA) && (read_held_r[i_release_head] == PIECES_ONE);
    o_release_pinned = o_release_ok
        && (i_release_drop || (read_kind_r[i_release_head] != ANSWER_DATA));
  end

  assign o_completing = completing;

  // DESCRIPTOR PICK
  // Up to three reads can be answered in one cycle, so each waits in READ_DUE and a find-first
  // pushes one descriptor per cycle
  logic      [ TAGS-1:0] desc_candidates;
  logic                  desc_pick_valid_r;
  logic      [TAG_W-1:0] desc_pick_r;
  logic                  desc_valid_r;
  cpl_desc_t             desc_r;

  always_comb begin
    for (int r = 0; r < TAGS; r++) begin
      desc_candidates[r] = (read_state_r[r] == READ_DUE);
    end
    if (desc_pick_valid_r) begin
      desc_candidates[desc_pick_r] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_pick_valid_r <= 1'b0;
      desc_valid_r      <= 1'b0;
    end else begin
      desc_pick_valid_r <= (desc_candidates != '0);
      desc_valid_r      <= desc_pick_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    desc_pick_r <= first_set(desc_candidates);
    if (desc_pick_valid_r) begin
      desc_r.head_tag <= tnb_pkg::TAG_W'(desc_pick_r);
      desc_r.kind     <= read_kind_r[desc_pick_r];
      desc_r.poisoned <= read_poisoned_r[desc_pick_r] && (read_kind_r[desc_pick_r] == ANSWER_DATA);
      desc_r.bypass   <= read_ro_r[desc_pick_r] || (read_kind_r[desc_pick_r] != ANSWER_DATA);
      desc_r.stamp    <= read_stamp_r[desc_pick_r];
    end
  end

  assign o_desc_valid = desc_valid_r;
  assign o_desc       = desc_r;

  // ANSWER COST
  // Kept under the head tag from the first issue and handed back when the read is let go,
  // which happens for at most one read per cycle. An answer-only read comes through the same
  // release port, so the two never meet. Nothing is handed back once the requester side has
  // failed, because its grant counter clears the budget in the function reset.
  logic [COST_W-1:0] read_cost_r          [TAGS];
  logic              read_freed;
  logic              cost_back;
  logic              cost_release_valid_r;
  logic [COST_W-1:0] cost_release_r;

  assign read_freed = o_release_pinned || o_release_last;
  assign cost_back = ((read_freed && !read_orphan_r[i_release_head]) || i_ans_release)
      && !i_event_near;

  always_ff @(posedge i_clk) begin
    if (i_open) begin
      read_cost_r[i_open_tag] <= i_open_cost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cost_release_valid_r <= 1'b0;
    end else begin
      cost_release_valid_r <= cost_back;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ans_release) begin
      cost_release_r <= i_ans_cost;
    end else if (read_freed) begin
      cost_release_r <= read_cost_r[i_release_head];
    end
  end

  assign o_cost_release_valid = cost_release_valid_r;
  assign o_cost_release       = cost_release_r;

  // READ NEXT STATE
  // Same order as the tags: the last piece written, the issue, the check, the release, the
  // expiry, and then the descriptor pick
  always_comb begin
    for (int r = 0; r < TAGS; r++) begin
      read_state_nxt[r]     = read_state_r[r];
      read_kind_nxt[r]      = read_kind_r[r];
      read_open_nxt[r]      = read_open_r[r];
      read_held_nxt[r]      = read_held_r[r];
      read_stamp_nxt[r]     = read_stamp_r[r];
      read_issued_nxt[r]    = read_issued_r[r];
      read_poisoned_nxt[r]  = read_poisoned_r[r];
      read_ro_nxt[r]        = read_ro_r[r];
      read_started_nxt[r]   = read_started_r[r];
      read_taken_nxt[r]     = read_taken_r[r];
      read_committed_nxt[r] = read_committed_r[r];
      read_gen_nxt[r]       = read_gen_r[r];
      read_orphan_nxt[r]    = read_orphan_r[r];

      if (i_written && (i_written_head == TAG_W'(r)) && (read_state_r[r] == READ_WAIT)) begin
        read_open_nxt[r] = read_open_r[r] - 1'b1;
        if (completing) begin
          read_state_nxt[r] = READ_DUE;
          read_kind_nxt[r]  = ANSWER_DATA;
        end
      end

      if (i_open && (i_open_tag == TAG_W'(r))) begin
        read_state_nxt[r]     = READ_WAIT;
        read_kind_nxt[r]      = ANSWER_DATA;
        read_open_nxt[r]      = PIECES_ONE;
        read_held_nxt[r]      = PIECES_ONE;
        read_issued_nxt[r]    = i_issue_last;
        read_stamp_nxt[r]     = '0;
        read_poisoned_nxt[r]  = 1'b0;
        read_ro_nxt[r]        = i_issue_ro;
        read_started_nxt[r]   = 1'b0;
        read_taken_nxt[r]     = 1'b0;
        read_committed_nxt[r] = 1'b0;
        read_orphan_nxt[r]    = 1'b0;
      end else if (i_add && (i_add_head == TAG_W'(r)) && (read_state_r[r] == READ_WAIT)) begin
        read_open_nxt[r]   = read_open_nxt[r] + 1'b1;
        read_held_nxt[r]   = read_held_r[r] + 1'b1;
        read_issued_nxt[r] = i_issue_last;
      end

      if (i_checked_data && (i_checked_head == TAG_W'(r)) && (read_state_nxt[r] == READ_WAIT)) begin
        read_poisoned_nxt[r] = read_poisoned_r[r] || i_checked_poisoned;
        read_stamp_nxt[r]    = i_checked_stamp;
      end

      if (o_end_error && (i_checked_head == TAG_W'(r))) begin
        read_state_nxt[r] = READ_DUE;
        read_kind_nxt[r]  = i_checked_kind;
      end

      if (o_release_ok && (i_release_head == TAG_W'(r))) begin
        read_held_nxt[r] = read_held_r[r] - 1'b1;
        if (o_release_pinned || o_release_last) begin
          read_state_nxt[r] = READ_FREE;
        end
      end

      if (o_end_expired && (i_expired_head == TAG_W'(r))) begin
        read_state_nxt[r] = READ_DUE;
        read_kind_nxt[r]  = ANSWER_SYNTH;
      end

      if (desc_pick_valid_r && (desc_pick_r == TAG_W'(r))) begin
        read_state_nxt[r] = READ_QUEUED;
      end

      if (i_answer_started && (i_answer_started_tag == TAG_W'(r))) begin
        read_started_nxt[r] = 1'b1;
      end

      if (i_take && (i_take_tag == TAG_W'(r))) begin
        read_taken_nxt[r] = 1'b1;
      end

      if (i_commit && (i_commit_tag == TAG_W'(r))) begin
        read_committed_nxt[r] = 1'b1;
      end

      // CONTAINMENT
      // The event comes last, so a read that completes, ends, is taken by the emission or has its
      // first completion chosen in the same cycle is judged by the state it has just reached. A
      // taken answer that is not yet synthesized and whose first completion was not chosen is
      // recalled: the emission drops what it built, and a new descriptor is pushed.
      o_synth_heads[r] = 1'b0;
      recall[r] = 1'b0;
      if (i_event_near) begin
        if (read_state_nxt[r] == READ_WAIT) begin
          read_state_nxt[r] = READ_FREE;
        end else if (read_state_nxt[r] != READ_FREE) begin
          read_orphan_nxt[r] = 1'b1;
        end
      end else if (i_event_far && (read_state_nxt[r] != READ_FREE) && !read_committed_nxt[r]) begin
        o_synth_heads[r] = 1'b1;
        recall[r] = read_taken_nxt[r] && (read_kind_nxt[r] != ANSWER_SYNTH);
        read_kind_nxt[r] = ANSWER_SYNTH;
        if ((read_state_nxt[r] == READ_WAIT) || recall[r]) begin
          read_state_nxt[r] = READ_DUE;
        end
        if (recall[r]) begin
          read_taken_nxt[r] = 1'b0;
          read_gen_nxt[r]   = !read_gen_r[r];
        end
      end
      o_live_after[r] = (read_state_nxt[r] != READ_FREE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < TAGS; r++) begin
        read_state_r[r] <= READ_FREE;
      end
    end else begin
      read_state_r <= read_state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_kind_r     <= read_kind_nxt;
    read_open_r     <= read_open_nxt;
    read_held_r     <= read_held_nxt;
    read_stamp_r    <= read_stamp_nxt;
    read_issued_r   <= read_issued_nxt;
    read_poisoned_r <= read_poisoned_nxt;
    read_ro_r       <= read_ro_nxt;
    read_started_r  <= read_started_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_taken_r     <= '0;
      read_committed_r <= '0;
      read_gen_r       <= '0;
      read_orphan_r    <= '0;
    end else begin
      read_taken_r     <= read_taken_nxt;
      read_committed_r <= read_committed_nxt;
      read_gen_r       <= read_gen_nxt;
      read_orphan_r    <= read_orphan_nxt;
    end
  end

  always_comb begin
    for (int r = 0; r < TAGS; r++) begin
      o_open_reads[r] = (read_state_r[r] != READ_FREE);
      o_answered_reads[r] = (read_state_r[r] inside {READ_DUE, READ_QUEUED});
      o_read_kind[r] = read_kind_r[r];
      o_read_stranded[r] = read_orphan_r[r] && read_taken_r[r] && (read_state_r[r] == READ_QUEUED);
    end
  end

  assign o_read_orphan = read_orphan_r;
  assign o_read_gen    = read_gen_r;
  assign o_idle        = (o_open_reads == '0);

  // UNUSED BITS
  // The answer-started flags are kept for containment
  logic unused_bits;

  assign unused_bits = ^read_started_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TAGS-1:0] pushed_r;  // descriptor pushed since the read opened

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
    end else begin
      for (int r = 0; r < TAGS; r++) begin
        if (recall[r]) begin
          pushed_r[r] <= 1'b0;
        end
      end
      if (o_desc_valid) begin
        pushed_r[TAG_W'(o_desc.head_tag)] <= 1'b1;
      end
      if (i_open) begin
        pushed_r[i_open_tag] <= 1'b0;
      end
    end
  end

  a_open_free_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open |-> read_state_r[i_open_tag] == READ_FREE);

  a_add_waiting_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add && read_state_r[i_add_head] == READ_WAIT |-> !read_issued_r[i_add_head]);

  a_one_ending_per_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      completing |-> !(o_end_error && i_checked_head == i_written_head)
      && !(o_end_expired && i_expired_head == i_written_head));

  a_one_descriptor_per_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_valid |-> !pushed_r[TAG_W'(o_desc.head_tag)]
      && read_state_r[TAG_W'(o_desc.head_tag)] == READ_QUEUED);

  // A release issued before a recall reaches a read that waits for its new descriptor, and is
  // ignored there
  logic [TAGS-1:0] recalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recalled_r <= '0;
    end else begin
      for (int r = 0; r < TAGS; r++) begin
        if (recall[r]) begin
          recalled_r[r] <= 1'b1;
        end else if (read_state_r[r] != READ_DUE) begin
          recalled_r[r] <= 1'b0;
        end
      end
    end
  end

  a_release_answered_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> o_release_ok || recalled_r[i_release_head]);

  a_recall_taken_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recall != '0 |-> i_event_far);

  a_take_queued_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take |-> read_state_r[i_take_tag] == READ_QUEUED && !read_taken_r[i_take_tag]
      && !read_orphan_r[i_take_tag]);

  a_answer_started_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_answer_started |-> read_state_r[i_answer_started_tag] == READ_QUEUED);

  a_freed_read_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_freed |-> read_state_r[i_release_head] == READ_QUEUED
      && read_state_nxt[i_release_head] == READ_FREE);

  a_drop_orphan_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_ok && i_release_drop |-> read_orphan_r[i_release_head]);

  a_one_release_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_release && i_ans_release));

  a_commit_taken_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> read_state_r[i_commit_tag] == READ_QUEUED && read_taken_r[i_commit_tag]
      && !read_committed_r[i_commit_tag] && !read_orphan_r[i_commit_tag]);

  a_one_event_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_event_near && i_event_far));

  // A read given the synthesized response is still open with that kind, and a committed read
  // keeps its kind
  logic [TAGS-1:0] synth_heads_r;
  logic [TAGS-1:0] synth_kind;

  always_ff @(posedge i_clk) begin
    synth_heads_r <= o_synth_heads;
  end

  always_comb begin
    for (int r = 0; r < TAGS; r++) begin
      synth_kind[r] = (read_kind_r[r] == ANSWER_SYNTH) && (read_state_r[r] != READ_FREE);
    end
  end

  a_synth_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (synth_heads_r & ~synth_kind) == '0);

  a_committed_kind_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_committed_r != '0 |-> (o_synth_heads & read_committed_r) == '0);

  a_no_cost_after_near_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_near |=> !o_cost_release_valid);

  a_data_release_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_release_ok && read_kind_r[i_release_head] == ANSWER_DATA |-> read_held_r[i_release_head] != '0);
`endif

endmodule
