// Head tags of the answers taken by the emission, their start on TX and the tag releases.
module tnb_npt_emit_heads
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter int TAGS = tnb_pkg::TAGS,
    parameter int TAG_W = tnb_pkg::TAG_W,
    parameter int HEADS = 16,  // answers taken whose head tag is not yet released
    localparam int RING_W = $clog2(HEADS),
    localparam int RELEASE_W = (TAG_W > COST_W) ? TAG_W : COST_W
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    // answer taken
    input logic i_push,
    input logic i_push_ans,  // answer-only read
    input logic [RELEASE_W-1:0] i_push_value,  // head tag, or the cost of an answer-only read
    input logic i_push_gen,
    output logic [RING_W-1:0] o_push_slot,
    output logic o_room,
    // walk
    input logic i_tag_done,  // a later piece's last line is read
    input logic i_head_done,
    input logic [TAG_W-1:0] i_done_tag,
    input logic [RING_W-1:0] i_done_slot,
    input logic i_data_idle,
    // headers popped by the egress, then chosen and started on TX
    input logic i_fcpl_pop,
    input logic i_pop_first,
    input logic i_pop_ans,
    input logic i_pop_gen,
    input logic [RING_W-1:0] i_pop_slot,
    input logic [TAG_W-1:0] i_pop_tag,
    input logic i_fcpl_chosen,
    input logic i_fcpl_started,
    output logic o_fcpl_recall,  // the staged head belongs to a recalled answer
    input logic i_fcpl_flush,  // the egress drops its staged headers and this cycle's pop
    output logic o_egress_empty,
    // orphaned read at the take stage
    input logic i_take_drop,
    input logic [TAG_W-1:0] i_take_drop_tag,
    output logic o_release_free,
    // read state
    input logic [TAGS-1:0] i_read_gen,
    input logic [TAGS-1:0] i_read_orphan,
    input logic [TAGS-1:0] i_read_stranded,
    input logic i_discard,  // requester side failed, emission draining
    input logic i_event_near,
    input logic i_event_cut,  // requester side failed by link, its TX drops every chosen TLP
    output logic o_ring_empty,
    output logic o_commit,  // first completion of a read chosen by the egress
    output logic [TAG_W-1:0] o_commit_tag,
    output logic o_answer_started,
    output logic [TAG_W-1:0] o_answer_started_tag,
    output logic o_release_valid,
    output logic [RELEASE_W-1:0] o_release_tag,
    output logic o_release_drop,
    output logic o_release_ans
);

  localparam int PTR_W = RING_W + 1;
  // At most three headers are chosen and not started: the one chosen to follow and two in the TX
  // register slice. The flop FIFO needs a power of two. They are kept when the requester side
  // fails, because a held TX still sends them, and only a failure by link drops them.
  localparam int CHOSEN_DEPTH = 4;
  localparam int CHOSEN_COUNT_W = $clog2(CHOSEN_DEPTH + 1);

  // TYPES
  typedef struct packed {
    logic              first;
    logic              answer_only;
    logic              gen;
    logic [RING_W-1:0] slot;
    logic [TAG_W-1:0]  head_tag;
  } out_t;

  typedef struct packed {
    logic                 answer_only;
    logic                 gen;
    logic [RELEASE_W-1:0] value;
  } ring_t;

  localparam int OUT_W = $bits(out_t);

  // STAGED HEADERS
  // A mirror of the egress stage, in pop order. A header leaves it when the arbiter chooses it,
  // when the egress drops it for a recall or with the rest of the stage in a flush.
  out_t staged_head_r;
  out_t staged_spare_r;
  out_t staged_head_nxt;
  logic staged_head_valid_r;
  logic staged_spare_valid_r;
  logic staged_head_valid_nxt;
  logic staged_spare_valid_nxt;
  out_t pop_entry;
  logic staged_pop;
  logic recall_r;
  logic recall_nxt;

  // CHOSEN HEADERS
  logic chosen_valid;
  logic [OUT_W-1:0] chosen_data;
  out_t chosen_head;
  logic chosen_full;
  logic [CHOSEN_COUNT_W-1:0] chosen_count;
  logic [CHOSEN_COUNT_W-1:0] chosen_free;
  logic chosen_pop;
  logic chosen_cut_r;
  out_t start_entry;

  assign pop_entry = '{
          first: i_pop_first,
          answer_only: i_pop_ans,
          gen: i_pop_gen,
          slot: i_pop_slot,
          head_tag: i_pop_tag
      };
  assign chosen_head = out_t'(chosen_data);
  assign staged_pop = staged_head_valid_r && (i_fcpl_chosen || recall_r || i_discard);
  assign chosen_pop = chosen_valid && (i_fcpl_started || chosen_cut_r);
  assign start_entry = chosen_head;

  // The generation of a started header is not needed, because a recalled header never starts
  logic unused_start_gen;

  assign unused_start_gen = start_entry.gen;

  always_comb begin
    staged_head_valid_nxt  = staged_head_valid_r;
    staged_spare_valid_nxt = staged_spare_valid_r;
    staged_head_nxt        = staged_head_r;

    if (!staged_head_valid_r || staged_pop) begin
      staged_head_valid_nxt = staged_spare_valid_r || i_fcpl_pop;
      staged_head_nxt = staged_spare_valid_r ? staged_spare_r : pop_entry;
      staged_spare_valid_nxt = 1'b0;
    end else if (i_fcpl_pop) begin
      staged_spare_valid_nxt = 1'b1;
    end

    if (i_fcpl_flush) begin
      staged_head_valid_nxt  = 1'b0;
      staged_spare_valid_nxt = 1'b0;
    end

    // The flag is for the head of the next cycle, so the egress never grants a recalled header.
    // Each candidate is checked before the pop selects one.
    if (!staged_head_valid_r || staged_pop) begin
      recall_nxt = staged_spare_valid_r ? tnb_npt_pkg::stale(
          i_read_gen[staged_spare_r.head_tag], staged_spare_r.answer_only, staged_spare_r.gen) :
          i_fcpl_pop && tnb_npt_pkg::stale(i_read_gen[i_pop_tag], i_pop_ans, i_pop_gen);
    end else begin
      recall_nxt = tnb_npt_pkg::stale(i_read_gen[staged_head_r.head_tag], staged_head_r.answer_only,
                                      staged_head_r.gen);
    end
    recall_nxt = recall_nxt && staged_head_valid_nxt && !i_discard && !i_event_near;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_head_valid_r  <= 1'b0;
      staged_spare_valid_r <= 1'b0;
      recall_r             <= 1'b0;
      chosen_cut_r         <= 1'b0;
    end else begin
      staged_head_valid_r  <= staged_head_valid_nxt;
      staged_spare_valid_r <= staged_spare_valid_nxt;
      recall_r             <= recall_nxt;
      chosen_cut_r         <= i_event_cut || (chosen_cut_r && chosen_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    staged_head_r <= staged_head_nxt;
    if (i_fcpl_pop && staged_head_valid_r && !staged_pop) begin
      staged_spare_r <= pop_entry;
    end
  end

  tnb_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(CHOSEN_DEPTH)
  ) u_chosen_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_fcpl_chosen),
      .i_data (staged_head_r),
      .i_pop  (chosen_pop),
      .o_valid(chosen_valid),
      .o_data (chosen_data),
      .o_full (chosen_full),
      .o_count(chosen_count),
      .o_free (chosen_free)
  );

  assign o_fcpl_recall  = recall_r;
  assign o_egress_empty = !staged_head_valid_r && !chosen_valid;

  // COMMIT AND START
  // The answer kind of a read is final once its first completion is chosen
  logic             commit_r;
  logic [TAG_W-1:0] commit_tag_r;
  logic             answer_start;
  logic             answer_started_r;
  logic [TAG_W-1:0] answer_started_tag_r;

  assign answer_start = i_fcpl_started && start_entry.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r         <= 1'b0;
      answer_started_r <= 1'b0;
    end else begin
      commit_r <= i_fcpl_chosen && staged_head_r.first
          && !staged_head_r.answer_only && !i_discard && !i_event_near;
      answer_started_r <= answer_start && !start_entry.answer_only && !i_discard && !i_event_near;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_tag_r <= staged_head_r.head_tag;
    if (i_fcpl_started) begin
      answer_started_tag_r <= start_entry.head_tag;
    end
  end

  assign o_commit             = commit_r;
  assign o_commit_tag         = commit_tag_r;
  assign o_answer_started     = answer_started_r;
  assign o_answer_started_tag = answer_started_tag_r;

  // HEAD RING
  // A tag of a later piece is released when its last line has been read. The head tag is
  // released only once its lines are read and the first completion of its answer has started on
  // TX, so that the started report always names a read still held. Both are flagged per ring
  // slot. A recalled answer leaves the ring without a release, because its read has a new answer
  // on the way. An answer-only read has a ring entry too, and its release carries its cost.
  ring_t                 ring_r         [HEADS];
  logic  [    HEADS-1:0] done_r;
  logic  [    HEADS-1:0] started_r;
  ring_t                 ring_head;
  logic  [   RING_W-1:0] head_slot;
  logic  [    PTR_W-1:0] head_push_r;
  logic  [    PTR_W-1:0] head_release_r;
  logic                  ring_valid;
  logic                  ring_stale;
  logic                  head_release;
  logic                  ring_drop;
  logic                  ring_skip;
  logic                  release_r;
  logic                  release_drop_r;
  logic                  release_ans_r;
  logic  [RELEASE_W-1:0] release_tag_r;
  logic                  tag_done;
  logic                  take_drop;
  logic                  strand_drop;
  logic  [    TAG_W-1:0] strand_pick_r;

  assign tag_done = i_tag_done;
  assign take_drop = i_take_drop;
  assign head_slot = head_release_r[RING_W-1:0];
  assign ring_head = ring_r[head_slot];
  assign ring_valid = (head_release_r != head_push_r);
  assign ring_stale = tnb_npt_pkg::stale(
      i_read_gen[TAG_W'(ring_head.value)], ring_head.answer_only, ring_head.gen
  );
  assign o_room = (PTR_W'(head_push_r - head_release_r) != PTR_W'(HEADS));
  assign o_push_slot = head_push_r[RING_W-1:0];
  assign o_ring_empty = !ring_valid;

  // A later piece's release goes first, and the head waits for a free cycle
  assign head_release = ring_valid && !ring_stale && done_r[head_slot] && started_r[head_slot]
      && !tag_done && !i_discard && !i_event_near;
  assign ring_skip = ring_valid && ring_stale && !i_discard;
  // After a failure of the requester side the reads taken are let go without an answer, once
  // the walk has stopped reading their lines
  assign ring_drop = i_discard && ring_valid && i_data_idle && !tag_done;
  assign o_release_free = !tag_done && !head_release && !ring_drop;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      ring_r[head_push_r[RING_W-1:0]] <= '{
          answer_only: i_push_ans,
          gen: i_push_gen,
          value: i_push_value
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r    <= '0;
      started_r <= '0;
    end else begin
      if (i_head_done) begin
        done_r[i_done_slot] <= 1'b1;
      end
      if (answer_start) begin
        started_r[start_entry.slot] <= 1'b1;
      end
      if (i_push) begin
        done_r[head_push_r[RING_W-1:0]]    <= 1'b0;
        started_r[head_push_r[RING_W-1:0]] <= 1'b0;
      end
    end
  end

  // STRANDED READS
  // A read whose head was released before the requester side failed can still hold later
  // pieces that the discard stopped the walk from reading, and it has left the ring. Once the
  // discard is over such a read is let go by a drop release of its head tag, which frees all
  // of its pinned tags. Read state reaches this stage two cycles after a release, so no pick is
  // used while a release from the last three cycles may not be seen yet. Any release counts,
  // because a head or piece release issued before the event can free a read that the event
  // has just stranded.
  logic             strand_pick_valid_r;
  logic [      1:0] release_flight_r;
  logic             strand_flight;
  logic [TAG_W-1:0] strand_pick;

  always_comb begin
    strand_pick = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (i_read_stranded[t]) begin
        strand_pick = TAG_W'(t);
      end
    end
  end

  assign strand_flight = release_r || (release_flight_r != '0);
  assign strand_drop = strand_pick_valid_r && !strand_flight && o_release_free && !take_drop
      && !i_discard && !i_event_near;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strand_pick_valid_r <= 1'b0;
      release_flight_r    <= '0;
    end else begin
      strand_pick_valid_r <= (i_read_stranded != '0);
      release_flight_r    <= {release_flight_r[0], release_r};
    end
  end

  always_ff @(posedge i_clk) begin
    strand_pick_r <= strand_pick;
  end

  // RELEASE PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_push_r    <= '0;
      head_release_r <= '0;
      release_r      <= 1'b0;
    end else begin
      head_push_r <= head_push_r + PTR_W'(i_push);
      head_release_r <= head_release_r + PTR_W'(head_release || ring_drop || ring_skip);
      release_r      <= tag_done || head_release
          || (ring_drop && !ring_head.answer_only && !ring_stale) || take_drop || strand_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_done) begin
      release_tag_r  <= RELEASE_W'(i_done_tag);
      release_drop_r <= 1'b0;
      release_ans_r  <= 1'b0;
    end else if (head_release || ring_drop) begin
      release_tag_r  <= ring_head.value;
      release_drop_r <= ring_drop;
      release_ans_r  <= ring_head.answer_only;
    end else if (take_drop) begin
      release_tag_r  <= RELEASE_W'(i_take_drop_tag);
      release_drop_r <= 1'b1;
      release_ans_r  <= 1'b0;
    end else if (strand_drop) begin
      release_tag_r  <= RELEASE_W'(strand_pick_r);
      release_drop_r <= 1'b1;
      release_ans_r  <= 1'b0;
    end
  end

  assign o_release_valid = release_r;
  assign o_release_tag   = release_tag_r;
  assign o_release_drop  = release_drop_r;
  assign o_release_ans   = release_ans_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PTR_W-1:0] start_offset;
  logic [PTR_W-1:0] done_offset;

  assign start_offset = PTR_W'(RING_W'(start_entry.slot - head_slot));
  assign done_offset  = PTR_W'(RING_W'(i_done_slot - head_slot));

  // Egress handshakes
  a_pop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fcpl_pop |-> !staged_spare_valid_r || staged_pop);

  a_chosen_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fcpl_chosen |-> staged_head_valid_r && !recall_r && !tnb_npt_pkg::stale(
      i_read_gen[staged_head_r.head_tag], staged_head_r.answer_only, staged_head_r.gen
  ));

  a_chosen_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fcpl_chosen |-> !chosen_full || chosen_pop);

  a_started_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fcpl_started |-> chosen_valid);

  a_recall_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fcpl_recall |-> staged_head_valid_r);

  a_flush_empties_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fcpl_flush |=> !staged_head_valid_r && !staged_spare_valid_r);

  // A flushed header never starts, so its ring entry is let go only by the discard of an event
  a_flushed_headers_discarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fcpl_flush && (staged_head_valid_r || i_fcpl_pop) |-> i_event_near);

  a_fifo_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chosen_count + chosen_free == CHOSEN_COUNT_W'(CHOSEN_DEPTH));

  a_chosen_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_count <= CHOSEN_COUNT_W'(3));

  a_no_choice_while_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_cut_r |-> !i_fcpl_chosen);

  // Ring order and flags
  a_answer_start_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_start && !i_discard |-> start_offset < PTR_W'(head_push_r - head_release_r)
      && ring_r[start_entry.slot].answer_only == start_entry.answer_only
      && (start_entry.answer_only || ring_r[start_entry.slot].value == RELEASE_W'(start_entry.head_tag)));

  a_head_done_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_done && !i_discard |-> done_offset < PTR_W'(head_push_r - head_release_r)
      && (ring_r[i_done_slot].answer_only || RELEASE_W'(i_done_tag) == ring_r[i_done_slot].value));

  a_ring_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(head_push_r - head_release_r) <= PTR_W'(HEADS));

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);

  // A recalled answer never starts
  a_recalled_never_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_skip |-> !started_r[head_slot]);

  a_one_release_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tag_done, head_release, ring_drop, take_drop}
  ));

  a_stranded_drop_still_stranded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      strand_drop |-> i_read_stranded[strand_pick_r] && i_read_orphan[strand_pick_r]);
`endif

endmodule
