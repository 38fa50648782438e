// Posted write source of the egress, building the forwarded header and splitting writes for MPS 128.
module tnb_egr_post
  import tnb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  cfg_state_t                 i_cfg_state,
    input  logic                       i_valid,
    input  p_desc_t                    i_desc,
    output logic                       o_pop,             // pop, the queue head enters the stage
    input  logic                       i_event,
    input  logic                       i_fail,            // this side failed in the event
    input  logic                       i_pld_valid,
    input  logic       [         63:0] i_pld_data,        // lanes 0 and 1 of the payload head
    input  logic                       i_pld_free,        // no granted write still owes FIFO beats
    input  logic                       i_writes_started,  // every granted write has started
    input  logic                       i_tx_drop,         // TX drops a write this cycle
    output logic                       o_pld_pop,         // beat of a marker
    output logic       [P_PLD_PTR_W:0] o_pld_owed,        // FIFO beats of kept markers and writes
    output logic                       o_retire,          // dropped write or marker retired
    output logic                       o_drop,
    output logic                       o_marker_valid,
    output logic       [BAR0_DW_W-1:0] o_marker_dw,
    output logic       [          1:0] o_marker_dw_en,
    output logic       [         63:0] o_marker_data,
    output logic                       o_empty,
    output logic                       o_waiting,         // a write or marker is held here
    output logic                       o_advance,         // head left without a grant
    input  logic                       i_grant,
    output logic                       o_stage_valid,
    output tlp_hdr_t                   o_stage_hdr,
    output logic                       o_stage_4dw,
    output logic       [  BEATS_W-1:0] o_stage_beats,
    output logic       [  BEAT_DW-1:0] o_stage_last_dw,   // valid DWs of the last payload beat
    output logic                       o_stage_retire,    // only or second part of its write
    // payload DWs of next cycle's head, if it is kept and if it is granted
    output logic       [ LENGTH_W-1:0] o_need_dw,
    output logic       [ LENGTH_W-1:0] o_need_dw_granted
);

  localparam int SPLIT_DW = 128 / 4;
  localparam int SPLIT_BEATS = SPLIT_DW / BEAT_DW;
  localparam logic [2:0] MPS_128 = 3'd0;
  localparam int BEAT_LANE_W = $clog2(BEAT_DW);

  // HELPERS
  function automatic logic [BEAT_DW-1:0] last_beat_dw(input logic [BEAT_LANE_W-1:0] tail);
    return (tail == '0) ? '1 : ~({BEAT_DW{1'b1}} << tail);
  endfunction

  function automatic tlp_hdr_t place_address(input logic [31:0] word0, input logic [31:0] word1,
                                             input logic [63:2] address, input logic long_form);
    tlp_hdr_t result;
    result[0] = word0;
    result[1] = word1;
    if (long_form) begin
      result[0][31:29] = FMT_4DW_DATA;
      result[2] = address[63:32];
      result[3] = {address[31:2], 2'b00};
    end else begin
      result[0][31:29] = FMT_3DW_DATA;
      result[2] = {address[31:2], 2'b00};
      result[3] = '0;
    end
    return result;
  endfunction

  // STAGE ENTRY
  typedef struct packed {
    tlp_hdr_t             hdr;
    logic                 long_header;
    logic [BEATS_W-1:0]   beats;
    logic [BEAT_DW-1:0]   last_dw;
    logic                 retire;        // only or second part of its write
    logic                 first_part;
    logic                 second_part;
    logic                 marker;
    logic [BAR0_DW_W-1:0] marker_dw;
    logic [1:0]           marker_dw_en;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // Second part of a split write, taken with the first and staged right behind it
  logic                        part2_wait_r;
  logic                        part2_wait_nxt;
  logic                        part2_ready_r;  // second part address computed
  logic                        part2_ready_nxt;
  logic         [        63:2] part2_base_r;  // DW address of the first part
  logic         [        63:7] part2_address_r;  // byte address bits of the second part
  logic         [        31:0] part2_dw0_r;
  logic         [        31:0] part2_dw1_r;
  logic         [ BEATS_W-1:0] part2_beats_r;
  logic         [ BEAT_DW-1:0] part2_last_dw_r;
  logic         [LENGTH_W-1:0] part2_length_r;

  logic                        ready;
  logic                        take;
  logic                        split;
  logic                        part2_push;
  logic                        push;
  logic                        part1_4dw;
  logic                        part2_4dw;
  logic                        part2_one_dw;
  logic         [        63:2] part2_dw_address;
  logic         [LENGTH_W-1:0] part1_length;
  tlp_dw0_t                    dw0;
  tlp_req_dw1_t                dw1;
  tlp_dw0_t                    part2_dw0;
  tlp_req_dw1_t                part2_dw1;
  entry_t                      part1_entry;
  entry_t                      part2_entry;
  entry_t                      incoming;
  logic         [LENGTH_W-1:0] incoming_length;
  entry_t                      head;

  // Only the payload size, the attribute enables and the ID of the configuration state are used
  logic                        unused_cfg_state;

  assign unused_cfg_state = ^{i_cfg_state.bar0_base, i_cfg_state.bar2_base, i_cfg_state.bar4_base,
                              i_cfg_state.mem_enable, i_cfg_state.master_enable, i_cfg_state.mrrs,
                              i_cfg_state.ext_tag, i_cfg_state.msix_enable, i_cfg_state.msix_mask};

  // TAKE
  // A split write is popped with its first part, and no other write is taken until its second part
  // is staged.
  assign take = i_valid && ready && !part2_wait_r;
  assign o_pop = take;
  assign part2_push = part2_ready_r && ready;
  assign push = take || part2_push;

  assign split = (i_cfg_state.mps == MPS_128) && (i_desc.length > LENGTH_W'(SPLIT_DW)) &&
      !i_desc.drop && !i_desc.marker;
  assign part1_4dw = (i_desc.address[63:32] != '0);
  assign part1_length = split ? LENGTH_W'(SPLIT_DW) : i_desc.length;
  assign part2_one_dw = (i_desc.length == LENGTH_W'(SPLIT_DW + 1));
  assign part2_dw_address = {part2_address_r, part2_base_r[6:2]};
  assign part2_4dw = (part2_address_r[63:32] != '0);

  // HEADERS
  always_comb begin
    dw0 = '0;
    dw0.kind = TYPE_MEM;
    dw0.tc = i_desc.tc;
    dw0.ido = i_desc.ido;
    dw0.ep = i_desc.ep;
    dw0.ro = i_desc.ro && i_cfg_state.ro_enable;
    dw0.ns = i_desc.ns && i_cfg_state.ns_enable;
    dw0.length = part1_length;

    dw1 = '0;
    dw1.requester_id = i_cfg_state.id;
    dw1.first_be = i_desc.first_be;
    dw1.last_be = split ? 4'hF : i_desc.last_be;

    part2_dw0 = dw0;
    part2_dw0.length = i_desc.length - LENGTH_W'(SPLIT_DW);

    part2_dw1 = dw1;
    part2_dw1.first_be = part2_one_dw ? i_desc.last_be : 4'hF;
    part2_dw1.last_be = part2_one_dw ? 4'h0 : i_desc.last_be;

    part1_entry = '0;
    part1_entry.hdr = place_address(dw0, dw1, i_desc.address, part1_4dw);
    part1_entry.long_header = part1_4dw;
    part1_entry.beats = split ? BEATS_W'(SPLIT_BEATS) : i_desc.beats;
    part1_entry.last_dw = last_beat_dw(part1_length[BEAT_LANE_W-1:0]);
    part1_entry.retire = !split;
    part1_entry.first_part = split;
    part1_entry.marker = i_desc.marker;
    part1_entry.marker_dw = i_desc.address[BAR0_SHIFT-1:2];
    part1_entry.marker_dw_en = {
      (i_desc.length == LENGTH_W'(2)) && (i_desc.last_be == 4'hF), i_desc.first_be == 4'hF
    };

    part2_entry = '0;
    part2_entry.hdr = place_address(part2_dw0_r, part2_dw1_r, part2_dw_address, part2_4dw);
    part2_entry.long_header = part2_4dw;
    part2_entry.beats = part2_beats_r;
    part2_entry.last_dw = part2_last_dw_r;
    part2_entry.retire = 1'b1;
    part2_entry.second_part = 1'b1;

    incoming = part2_push ? part2_entry : part1_entry;
    incoming_length = part2_push ? part2_length_r : part1_length;
  end

  // STAGE
  // Entries are marked on the event. A marked head is discarded rather than offered, except for the
  // second part of a write whose first part has been granted while this side stays live, and for a
  // marker that was already at the head when the event came.
  logic part2_mark_r;  // pending second part marked
  logic part2_mark_nxt;
  logic part2_live_r;  // first part granted, second part must be sent
  logic part2_live_nxt;
  logic marker_live_r;  // marker at the head before an event, still applied
  logic marker_live_nxt;
  logic head_valid;
  logic head_marked;
  logic head_drop;
  logic head_marker;
  logic head_write;  // kept write at the head, offered unless due markers are ahead of it
  logic leave;

  assign head_drop = head_marked && !(head.second_part && part2_live_r) &&
      !(head.marker && marker_live_r);
  assign head_marker = head_valid && head.marker && !head_drop;
  assign head_write = head_valid && !head.marker && !head_drop;

  tnb_egr_stage #(
      .WIDTH(ENTRY_W)
  ) u_stage (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (push),
      .i_entry          (incoming),
      .i_need_dw        (incoming_length),
      .o_ready          (ready),
      .i_grant          (i_grant || leave),
      .i_flush          (1'b0),
      .i_mark_in        (part2_push ? part2_mark_r : i_desc.drop),
      .i_mark           (i_event),
      .o_marked         (head_marked),
      .o_valid          (head_valid),
      .o_entry          (head),
      .o_need_dw        (o_need_dw),
      .o_need_dw_granted(o_need_dw_granted)
  );

  // RETIRE ORDER
  // Writes and markers retire in order, so an entry at the head waits until every write granted
  // before it has started. Once this side has failed, nothing in ord waits on the retires of the
  // writes toward it, and a write left on TX can be held there for good. The entries behind such a
  // write then retire without waiting for it, and ord counts each retire against its oldest write.
  // They still avoid a cycle in which TX drops a write, because one drop is counted per cycle.
  logic failed_r;  // this side failed while writes granted before the event had not started
  logic failed_nxt;
  logic retire_free;  // the head may retire this cycle

  assign failed_nxt  = (i_event && i_fail) || (failed_r && !i_writes_started);
  assign retire_free = i_writes_started || (failed_r && !i_tx_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r <= 1'b0;
    end else begin
      failed_r <= failed_nxt;
    end
  end

  // MARKERS
  // A marker is applied as soon as it is at the head and every write granted before it has
  // started, even if such a write still owes payload beats. No event drops it after that. Its DWs
  // sit in the payload FIFO behind those beats, so it waits in the due queue until its beat comes
  // up. The writes behind it are not offered before the due queue is empty, because their payload
  // follows the marker beats.
  //
  // Every due marker is still unretired, and ord keeps fewer than 2**(ARRIVAL_W-1) posted
  // writes unretired, so the due queue never fills.
  localparam int DUE_DEPTH = 2 ** (ARRIVAL_W - 1);
  localparam int DUE_COUNT_W = $clog2(DUE_DEPTH + 1);

  typedef struct packed {
    logic [BAR0_DW_W-1:0] dw;
    logic [1:0]           dw_en;
  } due_t;

  logic                   apply;
  logic                   apply_now;  // applied and retired in the same cycle
  logic                   due_push;
  logic                   due_pop;
  logic                   due_valid;
  logic                   due_full;
  due_t                   due_head;
  logic [DUE_COUNT_W-1:0] due_count;
  logic [DUE_COUNT_W-1:0] unused_due_free;
  logic                   quiet_r;  // this side failed, due markers leave its registers alone
  logic                   quiet_nxt;
  logic                   quiet;
  logic                   marker_go;  // the next marker can retire this cycle
  due_t                   due_entry;

  // A quiet marker does not read its beat, which the trim after the event drops with the others
  assign marker_go = quiet || (i_pld_free && i_pld_valid);
  assign apply = head_marker && retire_free;
  assign apply_now = apply && !due_valid && marker_go;
  assign due_push = apply && !apply_now;
  assign due_pop = due_valid && marker_go;
  assign due_entry = '{dw: head.marker_dw, dw_en: head.marker_dw_en};

  tnb_fifo #(
      .WIDTH($bits(due_t)),
      .DEPTH(DUE_DEPTH)
  ) u_due (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (due_push),
      .i_data (due_entry),
      .i_pop  (due_pop),
      .o_valid(due_valid),
      .o_data (due_head),
      .o_full (due_full),
      .o_count(due_count),
      .o_free (unused_due_free)
  );

  // A marker kept when this side fails was applied before its function reset, which clears what
  // it wrote, so it retires without a write and without its beat.
  assign quiet = quiet_r || (i_event && i_fail);
  assign quiet_nxt = (i_event && i_fail) || (quiet_r && (due_valid || marker_live_r));

  // DROPS
  // A dropped write leaves without its beats, which the trim after the event takes out of the
  // payload FIFO. It only waits for the writes and markers ahead of it to retire, one per cycle.
  logic drop_go;

  assign drop_go = head_valid && head_drop && !due_valid && retire_free;
  assign leave   = drop_go || apply;

  always_comb begin
    part2_live_nxt = part2_live_r;
    if (i_grant && head.first_part) begin
      part2_live_nxt = 1'b1;
    end
    if ((i_grant || leave) && head.second_part) begin
      part2_live_nxt = 1'b0;
    end
    if (i_event && i_fail) begin
      part2_live_nxt = 1'b0;
    end

    marker_live_nxt = marker_live_r;
    if (i_event && head_marker) begin
      marker_live_nxt = 1'b1;
    end
    if (leave) begin
      marker_live_nxt = 1'b0;
    end

    part2_mark_nxt = part2_mark_r;
    if (take) begin
      part2_mark_nxt = i_event;
    end else if (i_event) begin
      part2_mark_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part2_live_r  <= 1'b0;
      marker_live_r <= 1'b0;
      part2_mark_r  <= 1'b0;
      quiet_r       <= 1'b0;
    end else begin
      part2_live_r  <= part2_live_nxt;
      marker_live_r <= marker_live_nxt;
      part2_mark_r  <= part2_mark_nxt;
      quiet_r       <= quiet_nxt;
    end
  end

  assign o_pld_pop      = (apply_now || due_pop) && !quiet;
  assign o_retire       = (drop_go && head.retire) || apply_now || due_pop;
  assign o_drop         = drop_go && head.retire;
  assign o_marker_valid = (apply_now || due_pop) && !quiet;
  assign o_marker_dw    = due_valid ? due_head.dw : head.marker_dw;
  assign o_marker_dw_en = due_valid ? due_head.dw_en : head.marker_dw_en;
  assign o_marker_data  = i_pld_data;
  assign o_advance      = leave;
  assign o_empty        = !head_valid && !part2_wait_r && !due_valid;
  assign o_stage_valid  = head_write && !due_valid;

  // SECOND PART
  always_comb begin
    part2_wait_nxt  = part2_wait_r;
    part2_ready_nxt = part2_wait_r && !part2_push;
    if (take && split) begin
      part2_wait_nxt = 1'b1;
    end else if (part2_push) begin
      part2_wait_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part2_wait_r  <= 1'b0;
      part2_ready_r <= 1'b0;
    end else begin
      part2_wait_r  <= part2_wait_nxt;
      part2_ready_r <= part2_ready_nxt;
    end
  end

  // The +128 byte step is a full increment of address bits 63:7 with a register stage of its own,
  // which is why the second part is staged two cycles after the take at the earliest.
  always_ff @(posedge i_clk) begin
    if (take) begin
      part2_base_r    <= i_desc.address;
      part2_dw0_r     <= part2_dw0;
      part2_dw1_r     <= part2_dw1;
      part2_beats_r   <= i_desc.beats - BEATS_W'(SPLIT_BEATS);
      part2_last_dw_r <= last_beat_dw(i_desc.length[BEAT_LANE_W-1:0]);
      part2_length_r  <= part2_dw0.length;
    end
    part2_address_r <= part2_base_r[63:7] + 1'b1;
  end

  // OUTPUTS
  assign o_stage_hdr     = head.hdr;
  assign o_stage_4dw     = head.long_header;
  assign o_stage_beats   = head.beats;
  assign o_stage_last_dw = head.last_dw;
  assign o_stage_retire  = head.retire;

  // WAITING
  // A write held behind due markers is not offered, yet it waits for TX like an offered one, so it
  // still runs the stall timer. So does a pending second part, unless the event dropped it. A
  // marker waits for TX too, at the head until the writes ahead have started and in the due queue
  // until their last beat has been taken.
  //
  // part2_live_r belongs to the second part at the head while there is one. A pending second part
  // behind it is of a write whose first part is still in the stage, so it is live only when the
  // head holds no second part.
  logic pending_live;  // first part of the pending second part granted
  logic part2_kept;

  assign pending_live = part2_live_r && !(head_valid && head.second_part);
  assign part2_kept = part2_wait_r && (!part2_mark_r || pending_live);
  assign o_waiting = head_write || part2_kept || head_marker || due_valid;

  // OWED BEATS
  // Beats that the kept entries still read from the payload FIFO, counted for the trim in the cycle
  // after an event, when every entry the event dropped is marked. A quiet marker owes none.
  localparam int OWED_W = P_PLD_PTR_W + 1;

  logic [OWED_W-1:0] marker_beats;
  logic [OWED_W-1:0] write_beats;

  assign marker_beats = quiet_r ? '0 : OWED_W'(due_count) + OWED_W'(head_marker);
  assign write_beats = (head_write ? OWED_W'(head.beats) : '0) +
      (part2_kept ? OWED_W'(part2_beats_r) : '0);
  assign o_pld_owed = marker_beats + write_beats;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_desc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_desc.length >= LENGTH_W'(1) && i_desc.length <= LENGTH_W'(MAX_PAYLOAD_DW));

  a_desc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> 7'(i_desc.beats) == length_beats(
      i_desc.length
  ));

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_valid);

  a_marker_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_desc.marker |-> i_desc.beats == BEATS_W'(1) &&
      (i_desc.length == LENGTH_W'(1) || i_desc.length == LENGTH_W'(2)));

  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_stage_valid && !leave);

  a_no_grant_at_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> !i_grant);

  a_beat_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (due_valid || apply) && !quiet && i_pld_free |-> i_pld_valid);

  a_drop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_go |-> !apply && !due_pop && !i_grant);

  a_due_behind_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_valid |-> i_writes_started || quiet_r);

  a_free_after_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_free |-> i_writes_started);

  a_drop_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> o_retire);

  a_part2_live_follows_part1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part2_live_r |-> part2_wait_r || (head_valid && head.second_part));

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take && part2_push));

  a_part2_address_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part2_ready_r |-> part2_wait_r && $past(
      part2_wait_r
  ));

  a_part2_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && split |=> part2_wait_r && !take);

  a_entry_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> 7'(incoming.beats) == length_beats(
      incoming_length
  ));

  a_part2_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part2_push |-> part2_length_r >= LENGTH_W'(1) && part2_length_r <= LENGTH_W'(SPLIT_DW));

  // Markers
  a_marker_shape_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head.marker |-> head.retire && head.beats == BEATS_W'(1));

  a_marker_behind_unstarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head.marker && !i_writes_started && !failed_r |-> !leave);

  a_marker_applied_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && head.marker && !head_drop && retire_free |-> leave);

  // Retire order
  a_failed_markers_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_r && head_marker |-> quiet_r);

  a_failed_nothing_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failed_r |-> !i_grant);

  a_drop_not_with_tx_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> !i_tx_drop);

  a_marker_kept_at_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event && head_marker && !leave |=> head_marker);

  a_due_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_push |-> !due_full);

  a_due_beats_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_pop && due_valid |-> due_pop);

  a_due_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_valid && !due_pop |=> due_valid && $stable(
      due_head
  ));

  a_no_write_past_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_valid |-> !o_stage_valid && !i_grant);

  a_marker_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apply_now || due_pop |-> o_retire && !o_drop);

  a_marker_new_at_event_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event && !(head_marker && !leave) |=> !head_marker);

  a_failed_side_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event && i_fail |-> !o_marker_valid);

  a_quiet_until_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet_r && (due_valid || marker_live_r) |=> quiet_r && !o_marker_valid);

  // Stall timer
  a_kept_write_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && !head_drop && !head.marker |-> o_waiting);

  a_offered_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stage_valid |-> o_waiting);

  a_marker_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_valid && head.marker && !head_drop) || due_valid |-> o_waiting);

  a_live_part2_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part2_wait_r && pending_live |-> o_waiting);
`endif

endmodule
