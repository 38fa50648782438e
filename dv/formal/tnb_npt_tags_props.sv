// Tag ownership and one answer per read for tnb_npt_tags, bound into the unit.
module tnb_npt_tags_props
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter int TAGS       = tnb_pkg::TAGS,
    parameter int TAG_W      = tnb_pkg::TAG_W,
    parameter int SHORT_TAGS = tnb_pkg::SHORT_TAGS
    // verilator lint_on VARHIDDEN
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_ext_tag,
    input logic             i_tag_ready,
    input logic [TAG_W-1:0] i_tag,
    input logic             i_shown_idle,        // state of the shown tag is free
    input logic             i_issue_valid,
    input logic             i_issue_first,
    input logic             i_event_legal,       // an event names a failed side
    input logic             i_issue_legal,       // piece order of the egress
    input logic             i_started_legal,     // started tag is held and not yet timed
    input logic             i_abort_legal,
    input logic             i_written_legal,     // buffer reports parts in order
    input logic             i_release_legal,     // emission releases held tags only
    input logic             i_desc_valid,
    input logic [TAG_W-1:0] i_desc_head,
    input logic [ TAGS-1:0] i_read_gen,          // answer generation, moved on by a recall
    input logic             i_take,              // emission took a descriptor
    input logic [TAG_W-1:0] i_take_tag,
    input logic             i_commit,            // first completion chosen by the egress
    input logic [TAG_W-1:0] i_commit_tag,

    // Read state inside the tracker
    input logic    [2*TAGS-1:0] i_read_states,   // read 0 in the top bits
    input logic    [3*TAGS-1:0] i_tag_states,    // tag 0 in the top bits
    input logic [TAG_W*TAGS-1:0] i_heads,        // head tag of each tag, tag 0 in the top bits
    input logic    [  TAGS-1:0] i_pinned,
    input logic    [  TAGS-1:0] i_read_committed, // first completion chosen
    input logic    [6*TAGS-1:0] i_read_open,      // pieces issued and not yet written
    input logic                 i_written_valid,  // a piece's last part written a cycle ago
    input logic    [ TAG_W-1:0] i_written_head,
    input logic                 i_checked_error,  // a far error ends a read in this cycle
    input logic    [ TAG_W-1:0] i_checked_head,
    input logic                 i_issuing,       // a read's later pieces are being issued
    input logic    [ TAG_W-1:0] i_issue_head,
    input logic    [  TAGS-1:0] i_read_issued,   // last piece issued
    input logic                 i_expire_valid,  // the tag below expires in this cycle
    input logic    [ TAG_W-1:0] i_expire_tag,
    input logic                 i_expired_valid, // an expiry ends a read in this cycle
    input logic    [ TAG_W-1:0] i_expired_head,
    input answer_e [  TAGS-1:0] i_read_kind,
    input logic    [  TAGS-1:0] i_read_taken,
    input logic                 i_pick_valid,    // read picked for the next descriptor
    input logic    [ TAG_W-1:0] i_pick_tag
);

  // ISSUE HISTORY
  logic             issued_r;
  logic [TAG_W-1:0] issued_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
    end else begin
      issued_r <= i_issue_valid;
    end
    issued_tag_r <= i_tag;
  end

  // ANSWERS PER READ
  // A read is named by its head tag from the issue of its first piece. A recall withdraws the
  // answer taken so far and moves the read's generation on, and the new descriptor may come in
  // the first cycle the new generation shows.
  logic [TAGS-1:0] answered_r;
  logic [TAGS-1:0] recalled_r;
  logic [TAGS-1:0] gen_seen_r;
  logic [TAGS-1:0] gen_flip;

  assign gen_flip = i_read_gen ^ gen_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_seen_r <= '0;
    end else begin
      gen_seen_r <= i_read_gen;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (!i_rst_n) begin
        answered_r[t] <= 1'b0;
        recalled_r[t] <= 1'b0;
      end else if (i_issue_valid && i_issue_first && (i_tag == TAG_W'(t))) begin
        answered_r[t] <= 1'b0;
        recalled_r[t] <= 1'b0;
      end else begin
        if (i_desc_valid && (i_desc_head == TAG_W'(t))) begin
          answered_r[t] <= 1'b1;
        end else if (gen_flip[t]) begin
          answered_r[t] <= 1'b0;
        end
        if (gen_flip[t]) begin
          recalled_r[t] <= 1'b1;
        end
      end
    end
  end

  // READ STATES
  // The encoding repeats the one of tnb_npt_reads
  localparam logic [1:0] READ_FREE = 2'd0;
  localparam logic [1:0] READ_WAIT = 2'd1;
  localparam logic [1:0] READ_DUE = 2'd2;
  localparam logic [1:0] READ_QUEUED = 2'd3;

  // The tag states repeat the encoding of tnb_npt_tags
  localparam logic [2:0] TAG_IDLE = 3'd0;
  localparam logic [2:0] TAG_ISSUED = 3'd1;
  localparam logic [2:0] TAG_PARTIAL = 3'd2;
  localparam logic [2:0] TAG_ARRIVED = 3'd3;
  localparam logic [2:0] TAG_DONE = 3'd4;
  localparam logic [2:0] TAG_QUAR = 3'd6;

  logic [      1:0] read_state[TAGS];
  logic [      2:0] tag_state [TAGS];
  logic             tag_idle  [TAGS];
  logic [TAG_W-1:0] head      [TAGS];

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      read_state[t] = i_read_states[2*(TAGS-1-t)+:2];
      tag_state[t]  = i_tag_states[3*(TAGS-1-t)+:3];
      tag_idle[t]   = (tag_state[t] == TAG_IDLE);
      head[t]       = i_heads[TAG_W*(TAGS-1-t)+:TAG_W];
    end
  end

  // EMISSION CONTRACT
  // The emission takes only a descriptor it was given, once, and only while its read is queued,
  // and a first completion is chosen only for an answer it took, once, while the read is still
  // queued. A recall withdraws the taken answer.
  logic [TAGS-1:0] offered_r;
  logic [TAGS-1:0] taken_r;
  logic            take_legal;
  logic            commit_legal;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < TAGS; t++) begin
      if (!i_rst_n || (i_issue_valid && i_issue_first && (i_tag == TAG_W'(t)))) begin
        offered_r[t] <= 1'b0;
        taken_r[t]   <= 1'b0;
      end else begin
        if (i_desc_valid && (i_desc_head == TAG_W'(t))) begin
          offered_r[t] <= 1'b1;
        end else if (i_take && (i_take_tag == TAG_W'(t))) begin
          offered_r[t] <= 1'b0;
        end
        if (i_take && (i_take_tag == TAG_W'(t))) begin
          taken_r[t] <= 1'b1;
        end else if (gen_flip[t] || (i_commit && (i_commit_tag == TAG_W'(t)))) begin
          taken_r[t] <= 1'b0;
        end
      end
    end
  end

  assign take_legal = !i_take
      || (offered_r[i_take_tag] && (read_state[i_take_tag] == READ_QUEUED));
  assign commit_legal = !i_commit || (taken_r[i_commit_tag] && !gen_flip[i_commit_tag]
      && (read_state[i_commit_tag] == READ_QUEUED));

  // The tag whose expiry ends a read in this cycle
  logic [TAG_W-1:0] expired_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_expire_valid) begin
      expired_tag_r <= i_expire_tag;
    end
  end

  // Pieces of each read, named by its head tag, that are issued and whose last part is not
  // yet counted as written, including a piece whose write or far error the read sees next
  logic [5:0] owed[TAGS];

  always_comb begin
    for (int r = 0; r < TAGS; r++) begin
      owed[r] = 6'(i_written_valid && (i_written_head == TAG_W'(r)))
          + 6'(i_checked_error && (i_checked_head == TAG_W'(r)));
    end
    for (int t = 0; t < TAGS; t++) begin
      if ((tag_state[t] inside {TAG_ISSUED, TAG_PARTIAL, TAG_ARRIVED})
          || ((tag_state[t] == TAG_QUAR) && i_expired_valid
          && (expired_tag_r == TAG_W'(t)))) begin
        owed[head[t]] = owed[head[t]] + 1'b1;
      end
    end
  end

  // INDUCTION INVARIANTS
  // A read is picked only while it waits for its descriptor with nothing offered, taken or
  // answered, and the descriptor comes a cycle later while the read is queued. Nothing is
  // offered or taken while a read waits for data or for its descriptor, and an answer stays
  // counted only while the read is queued or free. A recall leaves the read waiting for its
  // new descriptor with the synthesized kind, which it keeps until it is opened again.
  //
  // An open read holds its head tag, which names itself. A waiting read has a head piece that
  // still expects data or has it, or one that has just expired, and no first completion chosen.
  // An answered read keeps its head pinned. The open count of a waiting read equals its
  // pieces still owed, and a piece that expects data belongs to a waiting read, as does the
  // read whose later pieces are being issued.
  logic [TAGS-1:0] picked;
  logic [TAGS-1:0] described;
  logic [TAGS-1:0] read_kept;
  logic [TAGS-1:0] head_held;
  logic [TAGS-1:0] open_counted;
  logic [TAGS-1:0] piece_owned;
  logic            issue_owned;

  assign issue_owned = !i_issuing || ((read_state[i_issue_head] == READ_WAIT)
      && !i_read_issued[i_issue_head]);

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      piece_owned[t] = !(tag_state[t] inside {TAG_ISSUED, TAG_PARTIAL, TAG_ARRIVED})
          || (read_state[head[t]] == READ_WAIT);
      open_counted[t] = (read_state[t] != READ_WAIT)
          || (i_read_open[6*(TAGS-1-t)+:6] == owed[t]);
      head_held[t] = (read_state[t] == READ_FREE) || (!tag_idle[t] && (head[t] == TAG_W'(t))
          && ((read_state[t] == READ_WAIT) || i_pinned[t])
          && ((read_state[t] != READ_WAIT) || (tag_state[t] inside {TAG_ISSUED, TAG_PARTIAL,
          TAG_ARRIVED, TAG_DONE}) || ((tag_state[t] == TAG_QUAR) && i_expired_valid
          && (i_expired_head == TAG_W'(t)) && (expired_tag_r == TAG_W'(t)))))
          && (!(read_state[t] inside {READ_WAIT, READ_DUE}) || !i_read_committed[t]);
      picked[t]    = i_pick_valid && (i_pick_tag == TAG_W'(t));
      described[t] = i_desc_valid && (i_desc_head == TAG_W'(t));
      read_kept[t] = !(picked[t] && described[t])
          && (!described[t] || ((read_state[t] == READ_QUEUED) && !i_read_taken[t]
          && !offered_r[t]))
          && (!picked[t] || ((read_state[t] != READ_QUEUED) && !i_read_taken[t]
          && ((read_state[t] != READ_FREE) || !recalled_r[t]) && !offered_r[t] && !answered_r[t]))
          && (!(read_state[t] inside {READ_WAIT, READ_DUE}) || (!i_read_taken[t]
          && !offered_r[t]))
          && ((read_state[t] != READ_WAIT) || (!answered_r[t] && !recalled_r[t]))
          && (!offered_r[t] || !i_read_taken[t])
          && (!answered_r[t] || gen_flip[t] || (read_state[t] inside {READ_QUEUED, READ_FREE}))
          && (!recalled_r[t] || (read_state[t] == READ_FREE) || (i_read_kind[t] == ANSWER_SYNTH))
          && (!gen_flip[t] || ((read_state[t] == READ_DUE) && (i_read_kind[t] == ANSWER_SYNTH)));
    end
  end

  // RULES
  logic shown_free;
  logic shown_short;
  logic issued_not_shown;
  logic one_answer;
  logic one_recall;
  logic open_free;

  assign shown_free = !i_tag_ready || i_shown_idle;
  assign shown_short = !i_tag_ready || i_ext_tag || (i_tag < TAG_W'(SHORT_TAGS));
  assign issued_not_shown = !issued_r || !i_tag_ready || (i_tag != issued_tag_r);
  assign one_answer = !i_desc_valid || !answered_r[i_desc_head] || gen_flip[i_desc_head];
  assign one_recall = (gen_flip & recalled_r) == '0;
  assign open_free = !(i_issue_valid && i_issue_first) || (read_state[i_tag] == READ_FREE);

`ifdef FORMAL
  // Proofs start in reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // The egress offers a piece only while a tag is ready, and an event names a failed side. Under
  // TNB_FORMAL_SIBLINGS the inputs from the buffer and the emission keep the contracts of their
  // interfaces too.
  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_issue_ready : assume (!i_issue_valid || i_tag_ready);
      u_event_legal : assume (i_event_legal);
`ifdef TNB_FORMAL_SIBLINGS
      u_issue_legal : assume (i_issue_legal);
      u_started_legal : assume (i_started_legal);
      u_abort_legal : assume (i_abort_legal);
      u_written_legal : assume (i_written_legal);
      u_release_legal : assume (i_release_legal);
      u_take_legal : assume (take_legal);
      u_commit_legal : assume (commit_legal);
`ifdef TNB_FORMAL_OPEN_FREE
      u_open_free : assume (open_free);
`endif
`endif
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_shown_free : assert (shown_free);
      p_shown_short : assert (shown_short);
      p_issued_not_shown : assert (issued_not_shown);
`ifdef TNB_FORMAL_SIBLINGS
      p_one_answer : assert (one_answer);
      p_one_recall : assert (one_recall);
      h_read_kept : assert (read_kept == '1);
`ifdef TNB_FORMAL_OWNERSHIP
      p_open_free : assert (open_free);
      h_head_held : assert (head_held == '1);
      h_open_counted : assert (open_counted == '1);
      h_piece_owned : assert (piece_owned == '1);
      h_issue_owned : assert (issue_owned);
`endif
      c_answer : cover (i_desc_valid);
      c_answer_after_recall : cover (i_desc_valid && recalled_r[i_desc_head]);
`endif
    end
  end
`else
  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_issue_valid || i_tag_ready);

  a_event_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event_legal);

  a_inputs_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_legal && i_started_legal && i_abort_legal && i_written_legal && i_release_legal);

  a_emission_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_legal && commit_legal);

  a_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_free);

  a_shown_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shown_free);

  a_shown_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shown_short);

  a_issued_not_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issued_not_shown);

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_answer);

  a_one_recall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_recall);

  a_read_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_kept == '1);

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_held == '1);

  a_open_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_counted == '1);

  a_piece_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) piece_owned == '1);

  a_issue_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_owned);
`endif

endmodule

bind tnb_npt_tags tnb_npt_tags_props #(
    .TAGS      (TAGS),
    .TAG_W     (TAG_W),
    .SHORT_TAGS(SHORT_TAGS)
) u_npt_tags_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ext_tag      (i_far_cfg.ext_tag),
    .i_tag_ready    (o_tag_ready),
    .i_tag          (o_tag),
    .i_shown_idle   (tag_state_r[o_tag] == TAG_IDLE),
    .i_issue_valid  (i_issue_valid),
    .i_issue_first  (i_issue.first),
    .i_event_legal  (!i_event || i_near_fail || i_far_fail),
    .i_issue_legal  (!i_issue_valid || (i_issue.first ? !issuing_r : (issuing_r || abandon_r))),
    .i_started_legal(!i_np_started || ((tag_state_r[i_np_started_tag] != TAG_IDLE)
        && !armed_r[i_np_started_tag])),
    .i_abort_legal  (!i_cpl_abort || (!i_cpl_valid && !i_cpl_beat_valid)),
    .i_written_legal(!i_part_written
        || (writing_valid && (writing_head.tag == i_part_written_tag))),
    .i_release_legal(!i_release_valid || i_release_ans || (((i_release_tag >> TAG_W) == '0)
        && (tag_state_r[TAG_W'(i_release_tag)] != TAG_IDLE))),
    .i_desc_valid   (o_desc_valid),
    .i_desc_head    (o_desc.head_tag),
    .i_read_gen     (o_read_gen),
    .i_take         (i_take),
    .i_take_tag     (i_take_tag),
    .i_commit       (i_commit),
    .i_commit_tag   (i_commit_tag),
    .i_read_states  ({>>{u_reads.read_state_r}}),
    .i_tag_states   ({>>{tag_state_r}}),
    .i_heads        ({>>{head_r}}),
    .i_pinned       (pin_r),
    .i_read_committed(u_reads.read_committed_r),
    .i_read_open    ({>>{u_reads.read_open_r}}),
    .i_written_valid(written_valid_r),
    .i_written_head (written_head_r),
    .i_checked_error(checked_error_r),
    .i_checked_head (checked_head_r),
    .i_issuing      (issuing_r),
    .i_issue_head   (issue_head_r),
    .i_read_issued  (u_reads.read_issued_r),
    .i_expire_valid (expire_valid_r),
    .i_expire_tag   (expire_tag_r),
    .i_expired_valid(expired_valid_r),
    .i_expired_head (expired_head_r),
    .i_read_kind    (o_read_kind),
    .i_read_taken   (u_reads.read_taken_r),
    .i_pick_valid   (u_reads.desc_pick_valid_r),
    .i_pick_tag     (u_reads.desc_pick_r)
);
