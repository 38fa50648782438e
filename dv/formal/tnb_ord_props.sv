// Ordering of pieces and completions behind earlier posted writes in tnb_ord, bound into the unit.
module tnb_ord_props
  import tnb_pkg::*;
#(
    localparam int ARRIVALS       = 2 ** ARRIVAL_W,
    localparam int PUSHED_DEPTH   = ARRIVALS / 2,
    localparam int HDR_COUNT_W    = $clog2(P_HDR_DEPTH + 1),
    localparam int PUSHED_PTR_W   = $clog2(PUSHED_DEPTH),
    localparam int PUSHED_COUNT_W = $clog2(PUSHED_DEPTH + 1),
    localparam int NP_PTR_W       = $clog2(NP_DEPTH),
    localparam int NP_COUNT_W     = $clog2(NP_DEPTH + 1),
    localparam int CPL_PTR_W      = $clog2(CPL_DEPTH),
    localparam int CPL_COUNT_W    = $clog2(CPL_DEPTH + 1)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_event,
    input logic                 i_src_fail,
    input logic                 i_dst_fail,
    input logic                 i_p_hdr_valid,
    input logic                 i_p_drop,
    input logic [          5:0] i_p_hdr_free,
    input logic                 i_p_valid,
    input logic                 i_p_pop,
    input logic                 i_p_retire,
    input logic                 i_np_valid,
    input logic [ARRIVAL_W-1:0] i_np_stamp,
    input logic                 i_np_shown,      // head offered to the egress
    input logic                 i_np_pop,
    input logic                 i_np_pop_any,    // egress, tag tracker or drop pop
    input logic                 i_np_head_issued,
    input logic                 i_ans_valid,
    input logic                 i_ans_pop,
    input logic                 i_cpld_valid,
    input logic [ARRIVAL_W-1:0] i_cpld_stamp,
    input logic                 i_cpld_bypass,
    input logic                 i_cpld_shown,
    input logic                 i_cpld_pop,

    // Internal state, for the induction
    input logic      [     ARRIVAL_W-1:0] i_arrival,
    input logic      [     ARRIVAL_W-1:0] i_retire_ptr,
    input logic      [      ARRIVALS-1:0] i_retired,
    input logic      [   HDR_COUNT_W-1:0] i_hdr_count,
    input logic      [   HDR_COUNT_W-1:0] i_hdr_free,
    input logic      [   HDR_COUNT_W-1:0] i_number_free,
    input logic      [   HDR_COUNT_W-1:0] i_p_hdr_room,
    input logic      [  PUSHED_PTR_W-1:0] i_pushed_rd_ptr,
    input logic      [  PUSHED_PTR_W-1:0] i_pushed_wr_ptr,
    input logic      [PUSHED_COUNT_W-1:0] i_pushed_count,
    input logic      [     ARRIVAL_W-1:0] i_pushed_entry [PUSHED_DEPTH],
    input logic      [      NP_PTR_W-1:0] i_np_rd_ptr,
    input logic      [      NP_PTR_W-1:0] i_np_wr_ptr,
    input logic      [    NP_COUNT_W-1:0] i_np_count,
    input logic      [      NP_DEPTH-1:0] i_np_eligible,
    input np_desc_t                       i_np_entry     [    NP_DEPTH],
    input logic      [     CPL_PTR_W-1:0] i_cpl_rd_ptr,
    input logic      [     CPL_PTR_W-1:0] i_cpl_wr_ptr,
    input logic      [   CPL_COUNT_W-1:0] i_cpl_count,
    input logic      [     CPL_DEPTH-1:0] i_cpl_eligible,
    input cpl_desc_t                      i_cpl_entry    [   CPL_DEPTH]
);

  localparam int HELD_MAX = (CPL_DEPTH > ARRIVALS) ? CPL_DEPTH : ARRIVALS;
  localparam int HELD_W = $clog2(HELD_MAX + 1);
  localparam int SLOT_W = HELD_W + 1;  // slots and counts of every queue, with a carry

  // TRACK CHOICE
  // The prover picks the tracked write and entries. Simulation tracks the next one whenever free.
  logic pick_write;
  logic pick_np;
  logic pick_cpl;

`ifdef FORMAL
  (* anyseq *) logic pick_write_any;
  (* anyseq *) logic pick_np_any;
  (* anyseq *) logic pick_cpl_any;
  assign pick_write = pick_write_any;
  assign pick_np    = pick_np_any;
  assign pick_cpl   = pick_cpl_any;
`else
  assign pick_write = 1'b1;
  assign pick_np    = 1'b1;
  assign pick_cpl   = 1'b1;
`endif

  // NUMBERING
  // Writes are numbered from zero in the order of their pushes and drops. The egress retires
  // pushed writes in push order, after it has popped them.
  logic [ARRIVAL_W-1:0] number_r;
  logic [   HELD_W-1:0] pushed_r;  // pushed and not retired
  logic [   HELD_W-1:0] popped_r;  // popped and not retired
  logic                 numbered;

  assign numbered = i_p_hdr_valid || i_p_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      number_r <= '0;
      pushed_r <= '0;
      popped_r <= '0;
    end else begin
      number_r <= number_r + ARRIVAL_W'(numbered);
      pushed_r <= pushed_r + HELD_W'(i_p_hdr_valid) - HELD_W'(i_p_retire);
      popped_r <= popped_r + HELD_W'(i_p_pop) - HELD_W'(i_p_retire);
    end
  end

  // TRACKED WRITE
  // The age counts numbers handed out from the tracked write on, its own included, and stops
  // at its top value.
  logic              write_tracked_r;
  logic              write_pending_r;  // numbered and not retired
  logic [HELD_W-1:0] write_ahead_r;  // pushed writes retired before it
  logic [HELD_W-1:0] write_age_r;
  logic              write_start;

  assign write_start = numbered && pick_write && !write_tracked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_tracked_r <= 1'b0;
      write_pending_r <= 1'b0;
      write_ahead_r   <= '0;
      write_age_r     <= '0;
    end else if (write_start) begin
      write_tracked_r <= 1'b1;
      write_pending_r <= i_p_hdr_valid;
      write_ahead_r   <= pushed_r - HELD_W'(i_p_retire);
      write_age_r     <= HELD_W'(1);
    end else begin
      if (numbered && (write_age_r != '1)) begin
        write_age_r <= write_age_r + 1'b1;
      end
      if (write_pending_r && i_p_retire) begin
        if (write_ahead_r == '0) begin
          write_pending_r <= 1'b0;
        end else begin
          write_ahead_r <= write_ahead_r - 1'b1;
        end
      end
    end
  end

  // WRITE BEFORE STAMP
  // A stamp is the number of the first write its entry must not pass. The order of the tracked
  // write and a tracked entry is settled when the later of the two starts, while both numbers
  // are close to the numbering, and kept from then on. Comparing the stored numbers later
  // instead would go wrong once the numbering has wrapped past the stamp.
  function automatic logic [HELD_W:0] stamp_lead(input logic [ARRIVAL_W-1:0] stamp);
    logic [ARRIVAL_W-1:0] distance;
    distance = stamp - number_r;
    return (HELD_W + 1)'($signed(distance));
  endfunction

  function automatic logic write_first(input logic [ARRIVAL_W-1:0] stamp);
    logic [HELD_W+1:0] lead;
    lead = (HELD_W + 2)'($signed(stamp_lead(stamp)));
    if (write_start) begin
      return !lead[HELD_W+1] && (lead != '0);
    end
    lead = lead + (HELD_W + 2)'(write_age_r);
    return write_tracked_r && !lead[HELD_W+1] && (lead != '0);
  endfunction

  // Numbers still to be handed out after this cycle before the stamp is reached
  function automatic logic [HELD_W-1:0] stamp_left(input logic [ARRIVAL_W-1:0] stamp);
    logic [HELD_W:0] lead;
    logic [HELD_W-1:0] left;
    lead = stamp_lead(stamp);
    left = lead[HELD_W] ? '0 : HELD_W'(lead);
    return left - HELD_W'(numbered && (left != '0));
  endfunction

  // TRACKED NON-POSTED ENTRY
  logic [   HELD_W-1:0] np_held_r;
  logic                 np_tracked_r;
  logic [   HELD_W-1:0] np_ahead_r;
  logic [ARRIVAL_W-1:0] np_stamp_r;
  logic [   HELD_W-1:0] np_left_r;
  logic                 np_after_r;  // the tracked write comes before its stamp
  logic                 np_start;
  logic                 np_at_head;

  assign np_start   = i_np_valid && pick_np && !np_tracked_r;
  assign np_at_head = np_tracked_r && (np_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_held_r    <= '0;
      np_tracked_r <= 1'b0;
      np_ahead_r   <= '0;
    end else begin
      np_held_r <= np_held_r + HELD_W'(i_np_valid) - HELD_W'(i_np_pop_any);
      if (np_start) begin
        np_tracked_r <= 1'b1;
        np_ahead_r   <= np_held_r - HELD_W'(i_np_pop_any);
      end else if (np_tracked_r && i_np_pop_any) begin
        if (np_at_head) begin
          np_tracked_r <= 1'b0;
        end else begin
          np_ahead_r <= np_ahead_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (np_start) begin
      np_stamp_r <= i_np_stamp;
      np_left_r  <= stamp_left(i_np_stamp);
      np_after_r <= write_first(i_np_stamp);
    end else begin
      if (numbered && (np_left_r != '0)) begin
        np_left_r <= np_left_r - 1'b1;
      end
      if (write_start) begin
        np_after_r <= (np_left_r != '0);
      end
    end
  end

  // TRACKED COMPLETION ENTRY
  // A completion with the bypass bit, or one waiting at an event, is not held behind writes
  logic [   HELD_W-1:0] cpl_held_r;
  logic                 cpl_tracked_r;
  logic                 cpl_ordered_r;
  logic [   HELD_W-1:0] cpl_ahead_r;
  logic [ARRIVAL_W-1:0] cpl_stamp_r;
  logic [   HELD_W-1:0] cpl_left_r;
  logic                 cpl_after_r;
  logic                 cpl_start;
  logic                 cpl_at_head;

  assign cpl_start   = i_cpld_valid && pick_cpl && !cpl_tracked_r;
  assign cpl_at_head = cpl_tracked_r && (cpl_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_held_r    <= '0;
      cpl_tracked_r <= 1'b0;
      cpl_ordered_r <= 1'b0;
      cpl_ahead_r   <= '0;
    end else begin
      cpl_held_r <= cpl_held_r + HELD_W'(i_cpld_valid) - HELD_W'(i_cpld_pop);
      if (cpl_start) begin
        cpl_tracked_r <= 1'b1;
        cpl_ordered_r <= !i_cpld_bypass && !i_event;
        cpl_ahead_r   <= cpl_held_r - HELD_W'(i_cpld_pop);
      end else if (cpl_tracked_r) begin
        if (i_event) begin
          cpl_ordered_r <= 1'b0;
        end
        if (i_cpld_pop) begin
          if (cpl_at_head) begin
            cpl_tracked_r <= 1'b0;
          end else begin
            cpl_ahead_r <= cpl_ahead_r - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_start) begin
      cpl_stamp_r <= i_cpld_stamp;
      cpl_left_r  <= stamp_left(i_cpld_stamp);
      cpl_after_r <= write_first(i_cpld_stamp);
    end else begin
      if (numbered && (cpl_left_r != '0)) begin
        cpl_left_r <= cpl_left_r - 1'b1;
      end
      if (write_start) begin
        cpl_after_r <= (cpl_left_r != '0);
      end
    end
  end

  // INDUCTION INVARIANTS
  // The tracked write is the pushed-number FIFO entry write_ahead_r places from its head,
  // unretired, and the retire pointer has not passed it. Entries of that FIFO are unretired
  // and in increasing order from the pointer, and only numbers between the pointer and the
  // numbering carry a retired flag. A tracked entry that must wait for the write sits in its
  // queue slot with the eligible flag clear and a stamp within half the ring of the pointer.
  localparam int UNRETIRED_MAX = ARRIVALS / 2 - 1;

  // Slot of the entry offset places behind the read pointer, for an offset up to the depth
  function automatic logic [SLOT_W-1:0] slot_of(input logic [SLOT_W-1:0] pointer,
                                                input logic [SLOT_W-1:0] offset,
                                                input int depth);
    logic [SLOT_W-1:0] sum;
    sum = pointer + offset;
    return (sum >= SLOT_W'(depth)) ? sum - SLOT_W'(depth) : sum;
  endfunction

  logic [ARRIVAL_W-1:0] unretired;
  logic [ARRIVAL_W-1:0] write_number;
  logic [ARRIVAL_W-1:0] write_offset;
  logic [   SLOT_W-1:0] write_slot;
  logic [   SLOT_W-1:0] np_slot;
  logic [   SLOT_W-1:0] cpl_slot;
  logic [ARRIVAL_W-1:0] np_distance;
  logic [ARRIVAL_W-1:0] cpl_distance;
  logic                 pushed_kept;
  logic                 retired_kept;
  logic                 counts_kept;
  logic                 write_kept;
  logic                 np_kept;
  logic                 cpl_kept;

  always_comb begin
    unretired    = i_arrival - i_retire_ptr;
    write_number = number_r - ARRIVAL_W'(write_age_r);
    write_offset = write_number - i_retire_ptr;
    write_slot   = slot_of(SLOT_W'(i_pushed_rd_ptr), SLOT_W'(write_ahead_r), PUSHED_DEPTH);
    np_slot      = slot_of(SLOT_W'(i_np_rd_ptr), SLOT_W'(np_ahead_r), NP_DEPTH);
    cpl_slot     = slot_of(SLOT_W'(i_cpl_rd_ptr), SLOT_W'(cpl_ahead_r), CPL_DEPTH);
    np_distance  = np_stamp_r - i_retire_ptr;
    cpl_distance = cpl_stamp_r - i_retire_ptr;

    pushed_kept  = 1'b1;
    for (int position = 0; position < PUSHED_DEPTH; position++) begin
      logic [ARRIVAL_W-1:0] number;
      logic [ARRIVAL_W-1:0] offset;
      logic [ARRIVAL_W-1:0] previous;
      number = i_pushed_entry[slot_of(SLOT_W'(i_pushed_rd_ptr), SLOT_W'(position),
                                      PUSHED_DEPTH)];
      offset = number - i_retire_ptr;
      previous = offset;
      if (position > 0) begin
        previous = i_pushed_entry[slot_of(SLOT_W'(i_pushed_rd_ptr), SLOT_W'(position - 1),
                                          PUSHED_DEPTH)] - i_retire_ptr;
      end
      if (SLOT_W'(position) < SLOT_W'(i_pushed_count)) begin
        if (i_retired[number] || (offset >= unretired)
            || ((position > 0) && (offset <= previous))) begin
          pushed_kept = 1'b0;
        end
      end
    end

    retired_kept = 1'b1;
    for (int number = 0; number < ARRIVALS; number++) begin
      if (i_retired[number] && (ARRIVAL_W'(ARRIVAL_W'(number) - i_retire_ptr) >= unretired)) begin
        retired_kept = 1'b0;
      end
    end
  end

  assign counts_kept = (number_r == i_arrival) && (unretired <= ARRIVAL_W'(UNRETIRED_MAX))
      && (SLOT_W'(i_number_free) + SLOT_W'(unretired) == SLOT_W'(UNRETIRED_MAX))
      && (SLOT_W'(i_hdr_free) + SLOT_W'(i_hdr_count) == SLOT_W'(P_HDR_DEPTH))
      && (i_p_hdr_room <= i_number_free) && (i_p_hdr_room <= i_hdr_free)
      && (SLOT_W'(pushed_r) == SLOT_W'(i_pushed_count))
      && (SLOT_W'(i_pushed_count) <= SLOT_W'(unretired))
      && (SLOT_W'(pushed_r) == SLOT_W'(popped_r) + SLOT_W'(i_hdr_count))
      && (SLOT_W'(i_pushed_wr_ptr)
      == slot_of(SLOT_W'(i_pushed_rd_ptr), SLOT_W'(i_pushed_count), PUSHED_DEPTH))
      && (SLOT_W'(np_held_r) == SLOT_W'(i_np_count))
      && (SLOT_W'(i_np_count) <= SLOT_W'(NP_DEPTH))
      && (SLOT_W'(i_np_wr_ptr) == slot_of(SLOT_W'(i_np_rd_ptr), SLOT_W'(i_np_count), NP_DEPTH))
      && (SLOT_W'(cpl_held_r) == SLOT_W'(i_cpl_count))
      && (SLOT_W'(i_cpl_count) <= SLOT_W'(CPL_DEPTH))
      && (SLOT_W'(i_cpl_wr_ptr)
      == slot_of(SLOT_W'(i_cpl_rd_ptr), SLOT_W'(i_cpl_count), CPL_DEPTH));

  assign write_kept = !write_pending_r || ((write_age_r != '0)
      && (SLOT_W'(write_age_r) <= SLOT_W'(unretired)) && (write_ahead_r < pushed_r)
      && (i_pushed_entry[write_slot] == write_number) && !i_retired[write_number]);

  assign np_kept = !np_tracked_r || ((np_ahead_r < np_held_r)
      && (i_np_entry[np_slot].stamp == np_stamp_r) && (np_left_r <= HELD_W'(1))
      && ((np_left_r == '0) || ((np_stamp_r == number_r + 1'b1) && !i_np_eligible[np_slot]))
      && (!(write_pending_r && np_after_r) || (!i_np_eligible[np_slot]
      && (write_offset < np_distance) && (np_distance <= ARRIVAL_W'(ARRIVALS / 2)))));

  // Only a completion held behind writes is kept to the stamp window. A bypass stamp can lie
  // anywhere on the ring (see the input rules).
  assign cpl_kept = !cpl_tracked_r || ((cpl_ahead_r < cpl_held_r)
      && (i_cpl_entry[cpl_slot].stamp == cpl_stamp_r)
      && (!cpl_ordered_r || ((cpl_left_r <= HELD_W'(1))
      && ((cpl_left_r == '0) || ((cpl_stamp_r == number_r + 1'b1) && !i_cpl_eligible[cpl_slot]))))
      && (!(cpl_ordered_r && write_pending_r && cpl_after_r) || (!i_cpl_eligible[cpl_slot]
      && (write_offset < cpl_distance) && (cpl_distance <= ARRIVAL_W'(ARRIVALS / 2)))));

  // RULES
  logic np_waits;
  logic cpl_waits;
  logic np_ordered;
  logic cpl_ordered;

  assign np_waits    = np_at_head && write_pending_r && np_after_r;
  assign cpl_waits   = cpl_at_head && cpl_ordered_r && write_pending_r && cpl_after_r;
  assign np_ordered  = !(np_waits && i_np_shown);
  assign cpl_ordered = !(cpl_waits && i_cpld_shown);

  // INPUT RULES
  // rx numbers a write, pushed or dropped, only with header room, and the egress pops only
  // shown heads and retires writes it has popped. rx stamps a read with the count of writes
  // that passed S3 (at most one not yet numbered) and a completion part with the count when
  // it passed S3. A completion may wait in the tag tracker while later writes are numbered, so
  // its stamp may trail the numbering by less than half the ring, the most the queue compares
  // without ambiguity. A completion with the bypass bit has no stamp window, because a
  // synthesized answer carries the zero stamp of its read's opening or the stamp of an older part.
  localparam int CPL_STAMP_LAG = 2 ** (ARRIVAL_W - 1) - 1;

  logic                 writer_legal;
  logic                 reader_legal;
  logic [ARRIVAL_W-1:0] np_stamp_lead;
  logic [ARRIVAL_W-1:0] cpl_stamp_lag;
  logic                 stamps_legal;

  assign writer_legal = !(i_p_hdr_valid && i_p_drop) && (!numbered || (i_p_hdr_free != '0))
      && (!i_event || i_src_fail || i_dst_fail);
  assign reader_legal = (!i_p_pop || i_p_valid) && (!i_p_retire || (popped_r != '0))
      && (!i_np_pop || i_np_shown) && (!i_ans_pop || i_ans_valid)
      && (!i_cpld_pop || i_cpld_shown) && (!i_np_head_issued || i_np_shown);

  assign np_stamp_lead = i_np_stamp - number_r;
  assign cpl_stamp_lag = number_r - i_cpld_stamp;
  assign stamps_legal = (!i_np_valid || ((np_stamp_lead <= ARRIVAL_W'(1))
      && (np_held_r < HELD_W'(NP_DEPTH)))) && (!i_cpld_valid || ((i_cpld_bypass
      || (cpl_stamp_lag <= ARRIVAL_W'(CPL_STAMP_LAG)) || (cpl_stamp_lag == '1))
      && (cpl_held_r < HELD_W'(CPL_DEPTH))));

`ifdef FORMAL
  // Proofs start in reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      u_writer_legal : assume (writer_legal);
      u_reader_legal : assume (reader_legal);
      u_stamps_legal : assume (stamps_legal);
      p_np_ordered : assert (np_ordered);
      p_cpl_ordered : assert (cpl_ordered);
      h_counts_kept : assert (counts_kept);
      h_pushed_kept : assert (pushed_kept);
      h_retired_kept : assert (retired_kept);
      h_write_kept : assert (write_kept);
      h_np_kept : assert (np_kept);
      h_cpl_kept : assert (cpl_kept);
      c_np_waited : cover (np_waits && !i_np_shown);
      c_cpl_waited : cover (cpl_waits && !i_cpld_shown);
    end
  end
`else
  a_writer_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_legal);

  a_reader_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reader_legal);

  a_stamps_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stamps_legal);

  a_np_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_ordered);

  a_cpl_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_ordered);

  a_counts_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counts_kept);

  a_pushed_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushed_kept);

  a_retired_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_kept);

  a_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_kept);

  a_np_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_kept);

  a_cpl_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_kept);
`endif

endmodule

bind tnb_ord tnb_ord_props u_ord_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_event         (i_event),
    .i_src_fail      (i_src_fail),
    .i_dst_fail      (i_dst_fail),
    .i_p_hdr_valid   (i_p_hdr_valid),
    .i_p_drop        (i_p_drop),
    .i_p_hdr_free    (o_p_hdr_free),
    .i_p_valid       (o_p_valid),
    .i_p_pop         (i_p_pop),
    .i_p_retire      (p_retire_r),
    .i_np_valid      (i_np_valid),
    .i_np_stamp      (i_np_desc.stamp),
    .i_np_shown      (o_np_valid),
    .i_np_pop        (i_np_pop),
    .i_np_pop_any    (np_pop_any),
    .i_np_head_issued(i_np_head_issued),
    .i_ans_valid     (o_ans_valid),
    .i_ans_pop       (i_ans_pop),
    .i_cpld_valid    (i_cpld_valid),
    .i_cpld_stamp    (i_cpld_desc.stamp),
    .i_cpld_bypass   (i_cpld_desc.bypass),
    .i_cpld_shown    (o_cpld_valid),
    .i_cpld_pop      (i_cpld_pop),
    .i_arrival       (arrival_r),
    .i_retire_ptr    (retire_ptr_r),
    .i_retired       (retired_r),
    .i_hdr_count     (hdr_count),
    .i_hdr_free      (hdr_free_r),
    .i_number_free   (number_free_r),
    .i_p_hdr_room    (p_hdr_free_r),
    .i_pushed_rd_ptr (u_pushed_fifo.rd_ptr),
    .i_pushed_wr_ptr (u_pushed_fifo.wr_ptr),
    .i_pushed_count  (pushed_count),
    .i_pushed_entry  (u_pushed_fifo.entry_r),
    .i_np_rd_ptr     (u_np_queue.rd_ptr),
    .i_np_wr_ptr     (u_np_queue.wr_ptr),
    .i_np_count      (np_count),
    .i_np_eligible   (u_np_queue.eligible_r),
    .i_np_entry      (u_np_queue.entry_r),
    .i_cpl_rd_ptr    (u_cpl_queue.rd_ptr),
    .i_cpl_wr_ptr    (u_cpl_queue.wr_ptr),
    .i_cpl_count     (cpl_count),
    .i_cpl_eligible  (u_cpl_queue.eligible_r),
    .i_cpl_entry     (u_cpl_queue.entry_r)
);
