// Emission of the tag tracker, turning eligible answer descriptors into completions for the requester.
module tnb_npt_emit
  import tnb_pkg::*;
  import tnb_npt_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS      = tnb_pkg::TAGS,
    parameter  int TAG_W     = tnb_pkg::TAG_W,
    localparam int LINE_W    = TAG_W + SLOT_W,
    localparam int RELEASE_W = (TAG_W > COST_W) ? TAG_W : COST_W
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
    output logic o_rd_valid,
    output logic [LINE_W-1:0] o_rd_line,
    input logic i_rd_stall,
    input logic [DATA_W-1:0] i_rd_data,  // the cycle after an accepted read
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
    output logic o_fcpl_pld_valid,
    output logic [DATA_W-1:0] o_fcpl_pld_data,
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
  localparam int PLD_DEPTH = 8;
  localparam int PLD_COUNT_W = $clog2(PLD_DEPTH + 1);
  localparam int HDR_COUNT_W = $clog2(HDR_DEPTH + 1);
  localparam int OWED_W = PLD_COUNT_W + 1;

  localparam int CMD_W = $bits(seq_cmd_t);
  localparam int HDR_ENTRY_W = $bits(hdr_entry_t);
  // Only the ID and the payload size of the configuration state are used
  logic unused_cfg;

  assign unused_cfg = ^{i_near_cfg.bar0_base, i_near_cfg.bar2_base, i_near_cfg.bar4_base,
                        i_near_cfg.mem_enable, i_near_cfg.master_enable, i_near_cfg.mrrs,
                        i_near_cfg.ext_tag, i_near_cfg.ro_enable, i_near_cfg.ns_enable,
                        i_near_cfg.msix_enable, i_near_cfg.msix_mask};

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

  // ANSWER-ONLY READS
  ans_t ans_in;

  // Only the fields of the response are used
  logic unused_ans;

  assign unused_ans = ^{i_ans_desc.answer_only, i_ans_desc.address[63:12], i_ans_desc.stamp};

  always_comb begin
    ans_in.read.requester_id = i_ans_desc.requester_id;
    ans_in.read.tag = i_ans_desc.tag;
    ans_in.read.tc = i_ans_desc.tc;
    ans_in.read.ido = i_ans_desc.ido;
    ans_in.read.ro = i_ans_desc.ro;
    ans_in.read.ns = i_ans_desc.ns;
    ans_in.read.read_addr = {i_ans_desc.address[11:2], first_byte(i_ans_desc.first_be)};
    ans_in.read.read_bytes = read_bytes(i_ans_desc.length, i_ans_desc.first_be, i_ans_desc.last_be);
    ans_in.cost = i_ans_desc.cost;
  end

  // TAKE
  // The descriptor is popped while its context row is read. The pop looks only at
  // registered state, and a descriptor that cannot move on reads its row again, so the
  // row is on the RAM output in the cycle it moves. Answer-only reads from ord share the
  // stage and are taken only while no descriptor is offered. The descriptors of the reads
  // outstanding at an event are pushed one per cycle from the event, so those reads are
  // answered ahead of the ones that the freed budget lets in later, as the containment bound
  // needs. The answer kind and the generation are read from the read state when the answer
  // moves on. An event can still recall the answer until its first completion is chosen.
  // No answer-only read is popped in the cycle its requester side fails. Ord marks it for drop
  // in that cycle and drops it itself, while a pop would carry it past the discard to an egress
  // that is in function reset.
  logic                   take_valid_r;
  cpl_desc_t              take_desc_r;
  logic      [ TAG_W-1:0] take_head;
  logic                   take_ans_r;  // the stage holds an answer-only read
  ans_t                   take_ans_fields_r;
  logic                   take_all_ones_r;
  logic                   take_orphan;
  answer_e                take_kind;
  logic                   take_gen;
  logic                   take_move;
  logic                   take_drop;
  logic                   take_hold;
  logic                   pick_ans;
  logic                   read_valid_r;
  logic                   plan_free;
  logic                   head_room;
  logic                   discard_r;
  logic                   release_free;
  logic      [RING_W-1:0] push_slot;

  // Ordering fields are used by ord only
  logic                   unused_head;

  assign unused_head = ^{i_head.bypass, i_head.stamp, i_head.kind, take_desc_r.bypass,
                         take_desc_r.stamp, take_desc_r.kind};

  assign take_head = TAG_W'(take_desc_r.head_tag);
  assign take_orphan = !take_ans_r && i_read_orphan[take_head];
  assign take_kind = answer_e'(i_read_kind[take_head]);
  assign take_gen = i_read_gen[take_head];
  assign take_move = take_valid_r && !take_orphan && plan_free && head_room && !discard_r
      && !i_event_near;
  assign take_drop = take_valid_r && take_orphan && release_free;
  assign take_hold = take_valid_r && !take_move && !take_drop;
  assign pick_ans = i_ans_valid && !i_head_valid;
  assign o_head_pop = i_head_valid && !pick_ans && !take_hold;
  assign o_ans_pop = pick_ans && !take_hold && !i_event_near;
  assign context_ren = i_rst_n && (o_head_pop || take_hold);
  assign context_raddr = take_hold ? take_head : TAG_W'(i_head.head_tag);
  assign o_take = take_move && !take_ans_r;
  assign o_take_tag = take_head;

  // An answer-only read waiting here when the requester side fails is dropped with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
    end else begin
      take_valid_r <= o_head_pop || o_ans_pop || (take_hold && !(i_event_near && take_ans_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_head_pop) begin
      take_desc_r <= i_head;
    end
    if (o_ans_pop) begin
      take_ans_fields_r <= ans_in;
    end
    if (o_head_pop || o_ans_pop) begin
      take_ans_r      <= o_ans_pop;
      take_all_ones_r <= i_all_ones;
    end
  end

  // READ
  // One answer at a time is split here into completions at multiples of the MPS, one
  // completion per cycle. plan_addr_r is the first byte of the next completion.
  read_t                 read_r;
  read_t                 read_nxt;
  logic     [ADDR_W-1:0] plan_addr_r;
  logic                  plan_first_r;
  logic                  plan_last;
  logic                  plan_move;
  logic     [ADDR_W-1:0] plan_next_addr;
  logic                  cpl_take;

  answer_e               read_kind;
  context_t              read_fields;

  always_comb begin
    read_kind = take_ans_r ? ANSWER_SYNTH : take_kind;
    read_fields = take_ans_r ? take_ans_fields_r.read : context_row;

    read_nxt = '0;
    read_nxt.from_buffer = (read_kind == ANSWER_DATA);
    read_nxt.has_data = read_nxt.from_buffer || take_all_ones_r;
    read_nxt.ep = read_nxt.from_buffer && take_desc_r.poisoned;
    read_nxt.status = CPL_SC;
    read_nxt.mps256 = (mps_bytes(i_near_cfg.mps) == 9'd256);
    read_nxt.completer_id = i_near_cfg.id;
    read_nxt.requester_id = read_fields.requester_id;
    read_nxt.tag = read_fields.tag;
    read_nxt.tc = read_fields.tc;
    read_nxt.ido = read_fields.ido;
    read_nxt.ro = read_fields.ro;
    read_nxt.ns = read_fields.ns;
    read_nxt.head_tag = take_desc_r.head_tag;
    read_nxt.head_last_line = link_last_line_r[take_head];
    read_nxt.head_next = tnb_pkg::TAG_W'(link_next_r[take_head]);
    read_nxt.end_addr = ADDR_W'(read_fields.read_addr) + read_fields.read_bytes;
    read_nxt.last_addr = ADDR_W'(read_fields.read_addr) + read_fields.read_bytes - 1'b1;
    read_nxt.answer_only = take_ans_r;
    read_nxt.gen = take_gen && !take_ans_r;
    read_nxt.slot = push_slot;

    // A synthesized answer is all-ones data or one Completer Abort
    case (read_kind)
      ANSWER_UR: begin
        read_nxt.status   = CPL_UR;
        read_nxt.has_data = 1'b0;
      end
      ANSWER_CA: begin
        read_nxt.status   = CPL_CA;
        read_nxt.has_data = 1'b0;
      end
      ANSWER_SYNTH: begin
        read_nxt.status = take_all_ones_r ? CPL_SC : CPL_CA;
      end
      ANSWER_DATA: begin
      end
      default: begin
      end
    endcase
  end

  // A completion is the last when it starts in the MPS block of the read's last byte
  always_comb begin
    if (read_r.mps256) begin
      plan_last      = !read_r.has_data || (plan_addr_r[12:8] == read_r.last_addr[12:8]);
      plan_next_addr = {plan_addr_r[12:8] + 5'd1, 8'h00};
    end else begin
      plan_last      = !read_r.has_data || (plan_addr_r[12:7] == read_r.last_addr[12:7]);
      plan_next_addr = {plan_addr_r[12:7] + 6'd1, 7'h00};
    end
  end

  // A recalled answer stops splitting, and its completions already built are dropped later
  logic read_stale;

  assign read_stale = stale(i_read_gen[TAG_W'(read_r.head_tag)], read_r.answer_only, read_r.gen);
  assign plan_move  = read_valid_r && cpl_take && !read_stale;
  assign plan_free  = !read_valid_r || (plan_move && plan_last) || read_stale;

  // A failed requester side ends the split at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else if (i_event_near) begin
      read_valid_r <= 1'b0;
    end else if (take_move) begin
      read_valid_r <= 1'b1;
    end else if ((plan_move && plan_last) || read_stale) begin
      read_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_move) begin
      read_r       <= read_nxt;
      plan_addr_r  <= ADDR_W'(read_fields.read_addr);
      plan_first_r <= 1'b1;
    end else if (plan_move) begin
      plan_addr_r  <= plan_next_addr;
      plan_first_r <= 1'b0;
    end
  end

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
      .i_read      (read_r),
      .i_plan_addr (plan_addr_r),
      .i_plan_first(plan_first_r),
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
  logic                                 cmd_pop;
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
      .i_pop  (cmd_pop || cmd_drop),
      .o_valid(cmd_valid),
      .o_data (cmd_data),
      .o_full (cmd_full),
      .o_count(cmd_count),
      .o_free (cmd_free)
  );

  assign hdr_head = hdr_entry_t'(hdr_data);
  assign cmd_head = seq_cmd_t'(cmd_data);

  // PAYLOAD
  logic [PLD_COUNT_W-1:0] pld_count;
  logic                   cpl_done;
  logic                   cpl_done_beats;
  logic [     RING_W-1:0] done_slot;
  logic [      TAG_W-1:0] link_tag;
  logic                   tag_done;
  logic                   head_done;
  logic [      TAG_W-1:0] done_tag;
  logic                   seq_busy;
  logic                   data_idle;
  logic                   pld_drop;

  tnb_npt_emit_data #(
      .TAGS     (TAGS),
      .TAG_W    (TAG_W),
      .PLD_DEPTH(PLD_DEPTH)
  ) u_data (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmd_valid         (cmd_valid),
      .i_cmd_buffer        (cmd_head.buffer),
      .i_cmd_data          (cmd_head.data),
      .i_cmd_count         (cmd_head.count),
      .i_cmd_flush         (cmd_head.flush),
      .i_cmd_start         (cmd_head.start),
      .i_cmd_last          (cmd_head.last),
      .i_cmd_head_tag      (TAG_W'(cmd_head.head_tag)),
      .i_cmd_head_last_line(cmd_head.head_last_line),
      .i_cmd_head_next     (TAG_W'(cmd_head.head_next)),
      .i_cmd_line          (cmd_head.line),
      .i_cmd_shift         (cmd_head.shift),
      .i_cmd_answer_only   (cmd_head.answer_only),
      .i_cmd_gen           (cmd_head.gen),
      .i_cmd_slot          (cmd_head.slot),
      .i_read_gen          (i_read_gen),
      .i_cmd_hold          (discard_r || i_event_near),
      .o_cmd_pop           (cmd_pop),
      .o_seq_busy          (seq_busy),
      .o_idle              (data_idle),
      .o_link_tag          (link_tag),
      .i_link_next         (link_next_r[link_tag]),
      .i_link_last_line    (link_last_line_r[link_tag]),
      .o_rd_valid          (o_rd_valid),
      .o_rd_line           (o_rd_line),
      .i_rd_stall          (i_rd_stall),
      .i_rd_data           (i_rd_data),
      .o_tag_done          (tag_done),
      .o_head_done         (head_done),
      .o_done_tag          (done_tag),
      .o_done_slot         (done_slot),
      .o_cpl_done          (cpl_done),
      .o_cpl_done_beats    (cpl_done_beats),
      .o_pld_valid         (o_fcpl_pld_valid),
      .o_pld_data          (o_fcpl_pld_data),
      .i_pld_pop           (i_fcpl_pld_pop || pld_drop),
      .o_pld_count         (pld_count)
  );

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
      .i_push (cpl_done),
      .i_data (cpl_done_beats),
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
  logic                 heads_egress_empty;
  logic                 ring_empty;
  logic [RELEASE_W-1:0] push_value;

  assign push_value = take_ans_r ? RELEASE_W'(take_ans_fields_r.cost) : RELEASE_W'(take_head);

  tnb_npt_emit_heads #(
      .TAGS (TAGS),
      .TAG_W(TAG_W),
      .HEADS(HEADS)
  ) u_heads (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_push              (take_move),
      .i_push_ans          (take_ans_r),
      .i_push_value        (push_value),
      .i_push_gen          (take_gen && !take_ans_r),
      .o_push_slot         (push_slot),
      .o_room              (head_room),
      .i_tag_done          (tag_done),
      .i_head_done         (head_done),
      .i_done_tag          (done_tag),
      .i_done_slot         (done_slot),
      .i_data_idle         (data_idle),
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
  assign hdr_drop_empty = discard_r && !ready_valid && hdr_valid && data_idle;
  assign cmd_drop = discard_r && cmd_valid && !seq_busy;
  assign pld_drop = (drop_beats_r != '0) && (owed_r == '0);
  assign discard_done = !read_valid_r && !cpl_valid && !cmd_valid && !hdr_valid && data_idle
      && !o_fcpl_pld_valid && heads_egress_empty && ring_empty && (drop_beats_r == '0);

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

  assign o_idle = !take_valid_r && !read_valid_r && !cpl_valid && !cmd_valid && !hdr_valid
      && data_idle && !o_fcpl_pld_valid && heads_egress_empty && ring_empty && !discard_r
      && (drop_beats_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [OWED_W-1:0] owed_beats_now;
  logic [  TAGS-1:0] held_r;  // issued and not yet released by the emission

  assign owed_beats_now = owed_r + (i_fcpl_pop ? OWED_W'(hdr_head.beats) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (o_release_valid && !o_release_ans) begin
        held_r[TAG_W'(o_release_tag)] <= 1'b0;
      end
      if (i_issue_valid) begin
        held_r[i_issue_tag] <= 1'b1;
      end
    end
  end

  // Descriptor and issue inputs
  a_head_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head_valid);

  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid |-> !$isunknown(
      {i_head.head_tag, i_head.kind, i_head.poisoned}
  ));

  a_issue_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !$isunknown(
      {i_issue_tag, i_issue.first}
  ));

  a_answer_of_held_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_pop |-> held_r[TAG_W'(i_head.head_tag)]);

  // Completion arithmetic
  a_read_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_move && !take_ans_r |-> context_row.read_bytes != '0
    && 13'(context_row.read_addr) + context_row.read_bytes <= 13'd4096);

  // Buffer reads and releases
  a_rd_of_held_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid |-> held_r[o_rd_line[LINE_W-1:SLOT_W]]);

  // A stranded read's head tag was released once already, and its drop names it again
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release_valid && !o_release_ans && !o_release_drop |-> held_r[TAG_W'(o_release_tag)]);

  // FIFOs and the output handshake
  a_shown_with_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fcpl_valid |-> OWED_W'(pld_count) >= owed_r + OWED_W'(hdr_head.beats));

  a_ready_in_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_count <= hdr_count && hdr_count + hdr_free == HDR_COUNT_W'(HDR_DEPTH)
    && ready_count + ready_free == HDR_COUNT_W'(HDR_DEPTH));

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_done |-> !ready_full || ready_pop);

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

  // Answer-only reads and containment
  a_ans_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ans_pop |-> i_ans_valid && !i_head_valid && !o_head_pop);

  // The stage takes a new answer in every cycle it is free and one is offered
  a_take_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !take_hold && (i_head_valid || (i_ans_valid && !i_event_near)) |-> o_head_pop || o_ans_pop);

  a_ans_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_valid |-> !$isunknown(
      {i_ans_desc.length, i_ans_desc.first_be, i_ans_desc.last_be, i_ans_desc.cost}
  ));

  a_ans_read_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_move && take_ans_r |-> take_ans_fields_r.read.read_bytes != '0
    && 13'(take_ans_fields_r.read.read_addr) + take_ans_fields_r.read.read_bytes <= 13'd4096);

  a_take_live_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> !i_read_orphan[o_take_tag]);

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
    owed_r + drop_beats_r <= OWED_W'(pld_count));

  a_no_egress_pop_of_dropped_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pld_drop && i_fcpl_pld_pop));

  a_fifo_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_count + cmd_free == 2'(CMD_DEPTH));
`endif

endmodule
