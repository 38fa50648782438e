// Local completion queue and error message source of one side.
module tnb_cfg_cplq
  import tnb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_drop,               // own side failed in an event
    input  logic                    i_drop_spare,         // the drop keeps the covered entries
    input  logic                    i_drop_link,          // the drop is a link down or hot reset
    input  logic                    i_hold,               // function reset, nothing is offered
    input  logic                    i_push_next,          // a push enters the stage before i_push
    input  logic                    i_push,
    input  logic     [        15:0] i_push_requester_id,
    input  logic     [         9:0] i_push_tag,
    input  logic     [         2:0] i_push_tc,
    input  logic                    i_push_ido,
    input  logic                    i_push_ro,
    input  logic                    i_push_ns,
    input  logic     [LENGTH_W-1:0] i_push_length,
    input  logic     [         3:0] i_push_first_be,
    input  logic     [         3:0] i_push_last_be,
    input  logic     [         6:2] i_push_address,
    input  logic                    i_push_memory_read,   // counts bytes from the byte enables
    input  logic                    i_push_atomic,
    input  logic                    i_push_compare_swap,
    input  logic                    i_push_locked,
    input  logic     [         2:0] i_push_status,
    input  logic                    i_push_has_data,
    input  logic                    i_push_keep,          // covered by a waiting Initiate FLR
    input  logic                    i_push_fixed_id,      // sent with i_push_id, not the ID then
    input  logic     [        15:0] i_push_id,
    input  logic     [        63:0] i_push_data,
    input  logic     [        15:0] i_id,
    output logic                    o_cpl_valid,
    output loc_tlp_t                o_cpl_tlp,
    input  logic                    i_cpl_pop,
    output logic                    o_loc_release,
    input  logic                    i_raise_cor,
    input  logic                    i_raise_nonfatal,
    input  logic                    i_raise_fatal,
    output logic                    o_msg_valid,
    output loc_tlp_t                o_msg_tlp,
    input  logic                    i_msg_pop,            // message taken by the egress
    input  logic                    i_msg_chosen,         // granted to follow on the port
    input  logic                    i_msg_started,        // its header taken by TX
    output logic                    o_system_error_sent
);

  // COMPLETION ENTRY
  typedef struct packed {
    logic [15:0] requester_id;
    logic [9:0]  tag;
    logic [2:0]  tc;
    logic        ido;
    logic        ro;
    logic        ns;
    logic [2:0]  status;
    logic [11:0] byte_count;
    logic [6:0]  lower_address;
    logic        locked;
    logic        has_data;
    logic        two_dw;
    logic        keep;
    logic [63:0] data;
  } cpl_entry_t;

  // Completer ID of a request behind an Initiate FLR
  typedef struct packed {
    logic        fixed;
    logic [15:0] completer_id;
  } cpl_id_t;

  localparam int ENTRY_W = $bits(cpl_entry_t);
  localparam int ID_W = $bits(cpl_id_t);
  localparam int CPL_COUNT_W = $clog2(LOCAL_CPL_DEPTH + 1);
  localparam logic [11:0] DEFAULT_BYTE_COUNT = 12'd4;
  localparam logic [LENGTH_W-1:0] LENGTH_ONE = 10'd1;
  localparam logic [LENGTH_W-1:0] LENGTH_TWO = 10'd2;

  // BYTE COUNT AND LOWER ADDRESS
  logic [ 1:0] first_skip;  // disabled bytes below the first enabled byte
  logic [ 1:0] last_skip;  // disabled bytes above the last enabled byte
  logic [ 1:0] first_offset;  // lower address bits 1:0
  logic [ 3:0] end_be;
  logic [11:0] be_byte_count;
  logic [11:0] byte_count;
  logic [ 6:0] lower_address;

  assign end_be = (i_push_length == LENGTH_ONE) ? i_push_first_be : i_push_last_be;

  // A 1 DW read with no byte enabled counts as one byte, which the skip of 3 gives
  always_comb begin
    casez (i_push_first_be)
      4'b???1: first_skip = 2'd0;
      4'b??10: first_skip = 2'd1;
      4'b?100: first_skip = 2'd2;
      default: first_skip = 2'd3;
    endcase

    casez (end_be)
      4'b1???: last_skip = 2'd0;
      4'b01??: last_skip = 2'd1;
      4'b001?: last_skip = 2'd2;
      4'b0001: last_skip = 2'd3;
      default: last_skip = 2'd0;
    endcase

    first_offset = (i_push_first_be == 4'b0000) ? 2'd0 : first_skip;
  end

  // Length 0 stands for 1,024 DW and the 12-bit count of 4,096 bytes wraps to 0 as PCIe encodes it
  assign be_byte_count = {i_push_length, 2'b00} - 12'(first_skip) - 12'(last_skip);

  always_comb begin
    byte_count    = DEFAULT_BYTE_COUNT;
    lower_address = '0;
    if (i_push_memory_read) begin
      byte_count    = be_byte_count;
      lower_address = {i_push_address, first_offset};
    end else if (i_push_atomic) begin
      byte_count = i_push_compare_swap ? {1'b0, i_push_length, 1'b0} : {i_push_length, 2'b00};
    end
  end

  // COMPLETION QUEUE
  cpl_entry_t push_entry;
  cpl_entry_t head_entry;
  logic [ENTRY_W-1:0] head_bits;
  logic cpl_full;
  cpl_id_t push_id;
  cpl_id_t head_id;
  logic [ID_W-1:0] head_id_bits;
  logic id_head_valid;
  logic id_full;
  logic [CPL_COUNT_W-1:0] id_count;
  logic [CPL_COUNT_W-1:0] id_free;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic [CPL_COUNT_W-1:0] cpl_free;

  always_comb begin
    push_entry               = '0;
    push_entry.requester_id  = i_push_requester_id;
    push_entry.tag           = i_push_tag;
    push_entry.tc            = i_push_tc;
    push_entry.ido           = i_push_ido;
    push_entry.ro            = i_push_ro;
    push_entry.ns            = i_push_ns;
    push_entry.status        = i_push_status;
    push_entry.byte_count    = byte_count;
    push_entry.lower_address = lower_address;
    push_entry.locked        = i_push_locked;
    push_entry.has_data      = i_push_has_data;
    push_entry.two_dw        = (i_push_length == LENGTH_TWO);
    push_entry.data          = i_push_data;
    push_entry.keep          = i_push_keep;
  end

  assign push_id.fixed = i_push_fixed_id;
  assign push_id.completer_id = i_push_id;

  logic cpl_head_valid;
  logic cpl_pop;

  tnb_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOCAL_CPL_DEPTH)
  ) u_cpl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (push_entry),
      .i_pop  (cpl_pop),
      .o_valid(cpl_head_valid),
      .o_data (head_bits),
      .o_full (cpl_full),
      .o_count(cpl_count),
      .o_free (cpl_free)
  );

  assign head_entry = cpl_entry_t'(head_bits);

  // The kept IDs ride in a FIFO of their own beside the entries, in step with them, which keeps
  // each array of flops within 4,096 bits.
  tnb_fifo #(
      .WIDTH(ID_W),
      .DEPTH(LOCAL_CPL_DEPTH)
  ) u_id_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (push_id),
      .i_pop  (cpl_pop),
      .o_valid(id_head_valid),
      .o_data (head_id_bits),
      .o_full (id_full),
      .o_count(id_count),
      .o_free (id_free)
  );

  assign head_id = cpl_id_t'(head_id_bits);

  // COMPLETION DROP
  // On a drop every completion in the queue, in this cycle's push and in the stage before it is
  // discarded. Those are the oldest entries, so they are popped from the head one per cycle and
  // hidden from the egress meanwhile. Each returns its local entry as it goes, and a completion
  // the egress pops in the drop cycle returns its entry at that pop as usual.
  //
  // A kept entry waits hidden at the head until the drop of its reset. That drop spares it, so
  // the walk stops at it until the egress has taken it after the function reset, then goes on.
  // It is sent with the ID it was pushed with, because the function reset clears the ID.
  logic [CPL_COUNT_W-1:0] drop_left_r;
  logic [CPL_COUNT_W-1:0] drop_left_nxt;
  logic                   drop_spare_r;
  logic                   walking;
  logic                   head_spared;
  logic                   drop_pop;

  assign walking     = (drop_left_r != '0);
  assign head_spared = walking && drop_spare_r && head_entry.keep;
  assign drop_pop    = walking && cpl_head_valid && !head_spared;
  assign cpl_pop     = i_cpl_pop || drop_pop;
  assign o_cpl_valid = cpl_head_valid && (walking ? (head_spared && !i_hold) : !head_entry.keep);

  always_comb begin
    if (i_drop) begin
      drop_left_nxt = cpl_count + CPL_COUNT_W'(i_push) - CPL_COUNT_W'(cpl_pop) +
          CPL_COUNT_W'(i_push_next);
    end else begin
      drop_left_nxt = drop_left_r - CPL_COUNT_W'(drop_pop || (walking && i_cpl_pop));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_left_r  <= '0;
      drop_spare_r <= 1'b0;
    end else begin
      drop_left_r <= drop_left_nxt;
      if (i_drop) begin
        drop_spare_r <= i_drop_spare;
      end
    end
  end

  assign o_loc_release = cpl_pop;

  // COMPLETION HEADER
  tlp_dw0_t     cpl_dw0;
  tlp_cpl_dw1_t cpl_dw1;
  tlp_cpl_dw2_t cpl_dw2;

  always_comb begin
    cpl_dw0        = '0;
    cpl_dw0.fmt    = head_entry.has_data ? FMT_3DW_DATA : FMT_3DW;
    cpl_dw0.kind   = head_entry.locked ? TYPE_CPL_LOCK : TYPE_CPL;
    cpl_dw0.tag9   = head_entry.tag[9];
    cpl_dw0.tc     = head_entry.tc;
    cpl_dw0.tag8   = head_entry.tag[8];
    cpl_dw0.ido    = head_entry.ido;
    cpl_dw0.ro     = head_entry.ro;
    cpl_dw0.ns     = head_entry.ns;
    cpl_dw0.length = '0;
    if (head_entry.has_data) begin
      cpl_dw0.length = head_entry.two_dw ? LENGTH_TWO : LENGTH_ONE;
    end

    cpl_dw1               = '0;
    cpl_dw1.completer_id  = head_id.fixed ? head_id.completer_id : i_id;
    cpl_dw1.status        = head_entry.status;
    cpl_dw1.byte_count    = head_entry.byte_count;

    cpl_dw2               = '0;
    cpl_dw2.requester_id  = head_entry.requester_id;
    cpl_dw2.tag           = head_entry.tag[7:0];
    cpl_dw2.lower_address = head_entry.lower_address;

    o_cpl_tlp             = '0;
    o_cpl_tlp.hdr[0]      = cpl_dw0;
    o_cpl_tlp.hdr[1]      = cpl_dw1;
    o_cpl_tlp.hdr[2]      = cpl_dw2;
    if (head_entry.has_data) begin
      o_cpl_tlp.data[31:0] = head_entry.data[31:0];
      if (head_entry.two_dw) begin
        o_cpl_tlp.data[63:32] = head_entry.data[63:32];
      end
    end
  end

  // MESSAGE KINDS
  localparam int MSG_KINDS = 3;
  localparam int KIND_W = 2;
  localparam logic [KIND_W-1:0] KIND_COR = 2'd0;
  localparam logic [KIND_W-1:0] KIND_NONFATAL = 2'd1;
  localparam logic [KIND_W-1:0] KIND_FATAL = 2'd2;
  localparam int MSG_SLOTS = 4;  // one spare slot keeps the pointers a power of two
  localparam int SLOT_W = $clog2(MSG_SLOTS);
  localparam logic [4:0] TYPE_MSG_TO_ROOT = {TYPE_MSG_HI, 3'b000};

  // MESSAGE QUEUE
  // Kinds queue in the order they were raised. Each kind is held at most once, from its raise until
  // its header is taken by TX, so at most three slots are in use. The egress takes a message at the
  // take pointer, and the start of its header frees the kind at the free pointer. A local error and
  // a correctable error from the tag tracker can be raised in one cycle, and the local one queues
  // first.
  logic [   KIND_W-1:0] slot_r         [MSG_SLOTS];
  logic [   SLOT_W-1:0] write_ptr_r;
  logic [   SLOT_W-1:0] write_ptr_nxt;
  logic [   SLOT_W-1:0] take_ptr_r;
  logic [   SLOT_W-1:0] take_ptr_nxt;
  logic [   SLOT_W-1:0] free_ptr_r;
  logic [   SLOT_W-1:0] free_ptr_nxt;
  logic [MSG_KINDS-1:0] pending_r;
  logic [MSG_KINDS-1:0] pending_nxt;
  logic [MSG_KINDS-1:0] freed;
  logic [MSG_KINDS-1:0] open_kinds;
  logic                 push_local;
  logic                 push_cor;
  logic [   KIND_W-1:0] local_kind;
  logic [   KIND_W-1:0] msg_head_kind;
  logic [   KIND_W-1:0] started_kind;
  logic [          1:0] msg_chosen_r;
  logic [          1:0] msg_chosen_nxt;

  assign local_kind = i_raise_fatal ? KIND_FATAL : KIND_NONFATAL;
  assign msg_head_kind = slot_r[take_ptr_r];
  assign started_kind = slot_r[free_ptr_r];

  // A kind whose header starts in this cycle is free again, so an error in that cycle is not lost
  always_comb begin
    freed = '0;
    if (i_msg_started) begin
      freed[started_kind] = 1'b1;
    end
  end

  assign open_kinds = ~(pending_r & ~freed);
  assign push_local = (i_raise_fatal || i_raise_nonfatal) && open_kinds[local_kind];
  assign push_cor   = i_raise_cor && open_kinds[KIND_COR];

  // A drop empties the queue. Messages the egress has taken and not granted are dropped there, so
  // no start will come for them. A granted one is still sent unless the link went down, so its
  // slot and kind stay held until its header starts. The egress grants nothing in the drop cycle.
  always_comb begin
    msg_chosen_nxt = msg_chosen_r + 2'(i_msg_chosen) - 2'(i_msg_started);
    if (i_drop && i_drop_link) begin
      msg_chosen_nxt = '0;
    end
  end

  always_comb begin
    write_ptr_nxt = write_ptr_r + SLOT_W'(push_local) + SLOT_W'(push_cor);
    take_ptr_nxt  = take_ptr_r + SLOT_W'(i_msg_pop);
    free_ptr_nxt  = free_ptr_r + SLOT_W'(i_msg_started);

    pending_nxt   = pending_r & ~freed;
    if (push_local) begin
      pending_nxt[local_kind] = 1'b1;
    end
    if (push_cor) begin
      pending_nxt[KIND_COR] = 1'b1;
    end

    if (i_drop) begin
      write_ptr_nxt = free_ptr_nxt + SLOT_W'(msg_chosen_nxt);
      take_ptr_nxt  = write_ptr_nxt;
      pending_nxt   = '0;
      for (int k = 0; k < 3; k++) begin
        if (2'(k) < msg_chosen_nxt) begin
          pending_nxt[slot_r[free_ptr_nxt+SLOT_W'(k)]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      take_ptr_r   <= '0;
      free_ptr_r   <= '0;
      pending_r    <= '0;
      msg_chosen_r <= '0;
    end else begin
      write_ptr_r  <= write_ptr_nxt;
      take_ptr_r   <= take_ptr_nxt;
      free_ptr_r   <= free_ptr_nxt;
      pending_r    <= pending_nxt;
      msg_chosen_r <= msg_chosen_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_local) begin
      slot_r[write_ptr_r] <= local_kind;
    end
    if (push_cor) begin
      slot_r[write_ptr_r+SLOT_W'(push_local)] <= KIND_COR;
    end
  end

  assign o_msg_valid = (take_ptr_r != write_ptr_r);
  assign o_system_error_sent = i_msg_started && (started_kind != KIND_COR);

  // MESSAGE HEADER
  tlp_dw0_t msg_dw0;
  logic [7:0] msg_code;

  always_comb begin
    case (msg_head_kind)
      KIND_NONFATAL: msg_code = MSG_ERR_NONFATAL;
      KIND_FATAL:    msg_code = MSG_ERR_FATAL;
      default:       msg_code = MSG_ERR_COR;
    endcase

    msg_dw0          = '0;
    msg_dw0.fmt      = FMT_4DW;
    msg_dw0.kind     = TYPE_MSG_TO_ROOT;

    o_msg_tlp        = '0;
    o_msg_tlp.hdr[0] = msg_dw0;
    o_msg_tlp.hdr[1] = {i_id, 8'h00, msg_code};
  end

  // UNUSED BITS
  // The queue levels are read only by the assertions
  (* maybe_unused *) logic unused_bits;

  assign unused_bits = ^{cpl_full, cpl_count, cpl_free};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_id_fifo_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      id_head_valid == cpl_head_valid && id_full == cpl_full && id_count == cpl_count
      && id_free == cpl_free);

  a_cpl_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !cpl_full || i_cpl_pop);

  a_cpl_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_pop |-> o_cpl_valid);

  a_drop_hides_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walking && !head_spared |-> !o_cpl_valid);

  a_kept_hidden_until_spared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_head_valid && head_entry.keep && !head_spared |-> !o_cpl_valid);

  a_spared_hidden_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold && head_spared |-> !o_cpl_valid);

  a_kept_fixed_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && i_push_keep |-> i_push_fixed_id);

  a_spare_only_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_spare |-> i_drop);

  a_drop_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_left_r <= CPL_COUNT_W'(LOCAL_CPL_DEPTH));

  // The entries still to drop are in the queue or one cycle or two away from it
  a_drop_entries_arrive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_left_r > cpl_count |-> ##[0:2] cpl_head_valid);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loc_release |-> (i_cpl_pop != drop_pop));

  a_drop_empties_messages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |=> !o_msg_valid && $countones(
      pending_r
  ) == 32'(msg_chosen_r));

  a_no_msg_choice_at_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> !i_msg_chosen);

  a_drop_link_with_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_link |-> i_drop);

  // Slots in use, from the free pointer to the write pointer, and messages not yet taken
  logic [SLOT_W-1:0] sva_held;
  logic [SLOT_W-1:0] sva_waiting;

  assign sva_held    = write_ptr_r - free_ptr_r;
  assign sva_waiting = write_ptr_r - take_ptr_r;

  a_msg_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_pop |-> o_msg_valid);

  a_msg_started_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_msg_started |-> sva_held != sva_waiting);

  // Only a message the egress has taken can be granted, and only a granted one can start
  a_msg_chosen_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(msg_chosen_r) <= 32'(SLOT_W'(sva_held - sva_waiting)));

  a_msg_started_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_started |-> msg_chosen_r != '0);

  a_msg_one_local_raise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_raise_fatal && i_raise_nonfatal));

  a_msg_once_per_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sva_held) == $countones(
      pending_r
  ) && sva_waiting <= sva_held);

  a_msg_head_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msg_valid |-> pending_r[msg_head_kind]);

  a_two_dw_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && i_push_has_data |-> i_push_length inside {LENGTH_ONE, LENGTH_TWO});
`endif

endmodule
