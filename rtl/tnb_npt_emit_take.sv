// Take stage of the emission, taking answer descriptors and splitting each read into completions.
module tnb_npt_emit_take
  import tnb_pkg::*;
  import tnb_npt_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS      = tnb_pkg::TAGS,
    parameter  int TAG_W     = tnb_pkg::TAG_W,
    localparam int RELEASE_W = (TAG_W > COST_W) ? TAG_W : COST_W
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_state_t i_near_cfg,
    input logic i_all_ones,
    // descriptors from ord
    input logic i_head_valid,
    input cpl_desc_t i_head,
    output logic o_head_pop,
    input logic i_ans_valid,
    input np_desc_t i_ans_desc,
    output logic o_ans_pop,
    // context row and links of the head tag
    output logic o_context_ren,
    output logic [TAG_W-1:0] o_context_raddr,
    input context_t i_context_row,  // the cycle after the read
    input logic [SLOT_W-1:0] i_head_last_line,
    input logic [TAG_W-1:0] i_head_next,
    // read state
    input logic [TAGS-1:0][1:0] i_read_kind,
    input logic [TAGS-1:0] i_read_orphan,
    input logic [TAGS-1:0] i_read_gen,
    input logic i_event_near,
    input logic i_discard,
    output logic o_take,  // answer taken for the read
    output logic [TAG_W-1:0] o_take_tag,  // head tag at the stage
    output logic o_take_valid,
    // head ring
    output logic o_push,
    output logic o_push_ans,
    output logic [RELEASE_W-1:0] o_push_value,
    output logic o_push_gen,
    input logic [RING_W-1:0] i_push_slot,
    input logic i_head_room,
    output logic o_drop,  // orphaned read released without an answer
    input logic i_release_free,
    // completion plan
    input logic i_cpl_take,
    output logic o_plan_move,
    output read_t o_read,
    output logic [ADDR_W-1:0] o_plan_addr,
    output logic o_plan_first,
    output logic o_plan_last,
    output logic o_read_valid
);

  // Only the ID and the payload size of the configuration state are used
  logic unused_cfg;

  assign unused_cfg = ^{i_near_cfg.bar0_base, i_near_cfg.bar2_base, i_near_cfg.bar4_base,
                        i_near_cfg.mem_enable, i_near_cfg.master_enable, i_near_cfg.mrrs,
                        i_near_cfg.ext_tag, i_near_cfg.ro_enable, i_near_cfg.ns_enable,
                        i_near_cfg.msix_enable, i_near_cfg.msix_mask};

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
  logic                  take_valid_r;
  cpl_desc_t             take_desc_r;
  logic      [TAG_W-1:0] take_head;
  logic                  take_ans_r;  // the stage holds an answer-only read
  ans_t                  take_ans_fields_r;
  logic                  take_all_ones_r;
  logic                  take_orphan;
  answer_e               take_kind;
  logic                  take_gen;
  logic                  take_move;
  logic                  take_drop;
  logic                  take_hold;
  logic                  pick_ans;
  logic                  read_valid_r;
  logic                  plan_free;

  // Ordering fields are used by ord only
  logic                  unused_head;

  assign unused_head = ^{i_head.bypass, i_head.stamp, i_head.kind, take_desc_r.bypass,
                         take_desc_r.stamp, take_desc_r.kind};

  assign take_head = TAG_W'(take_desc_r.head_tag);
  assign take_orphan = !take_ans_r && i_read_orphan[take_head];
  assign take_kind = answer_e'(i_read_kind[take_head]);
  assign take_gen = i_read_gen[take_head];
  assign take_move = take_valid_r && !take_orphan && plan_free && i_head_room && !i_discard
      && !i_event_near;
  assign take_drop = take_valid_r && take_orphan && i_release_free;
  assign take_hold = take_valid_r && !take_move && !take_drop;
  assign pick_ans = i_ans_valid && !i_head_valid;
  assign o_head_pop = i_head_valid && !pick_ans && !take_hold;
  assign o_ans_pop = pick_ans && !take_hold && !i_event_near;
  assign o_context_ren = i_rst_n && (o_head_pop || take_hold);
  assign o_context_raddr = take_hold ? take_head : TAG_W'(i_head.head_tag);
  assign o_take = take_move && !take_ans_r;
  assign o_take_tag = take_head;
  assign o_take_valid = take_valid_r;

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

  // HEAD RING PUSH
  assign o_push       = take_move;
  assign o_push_ans   = take_ans_r;
  assign o_push_value = take_ans_r ? RELEASE_W'(take_ans_fields_r.cost) : RELEASE_W'(take_head);
  assign o_push_gen   = take_gen && !take_ans_r;
  assign o_drop       = take_drop;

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

  answer_e               read_kind;
  context_t              read_fields;

  always_comb begin
    read_kind = take_ans_r ? ANSWER_SYNTH : take_kind;
    read_fields = take_ans_r ? take_ans_fields_r.read : i_context_row;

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
    read_nxt.head_last_line = i_head_last_line;
    read_nxt.head_next = tnb_pkg::TAG_W'(i_head_next);
    read_nxt.end_addr = ADDR_W'(read_fields.read_addr) + read_fields.read_bytes;
    read_nxt.last_addr = ADDR_W'(read_fields.read_addr) + read_fields.read_bytes - 1'b1;
    read_nxt.answer_only = take_ans_r;
    read_nxt.gen = take_gen && !take_ans_r;
    read_nxt.slot = i_push_slot;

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
  assign plan_move  = read_valid_r && i_cpl_take && !read_stale;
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

  assign o_plan_move  = plan_move;
  assign o_read       = read_r;
  assign o_plan_addr  = plan_addr_r;
  assign o_plan_first = plan_first_r;
  assign o_plan_last  = plan_last;
  assign o_read_valid = read_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Descriptor inputs
  a_head_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head_valid);

  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid |-> !$isunknown(
      {i_head.head_tag, i_head.kind, i_head.poisoned}
  ));

  // Completion arithmetic
  a_read_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_move && !take_ans_r |-> i_context_row.read_bytes != '0
    && 13'(i_context_row.read_addr) + i_context_row.read_bytes <= 13'd4096);

  // Answer-only reads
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
`endif

endmodule
