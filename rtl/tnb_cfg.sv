// Configuration space, BAR0 registers, error reporting and local completions of one side.
module tnb_cfg
  import tnb_pkg::*;
#(
    parameter logic        SIDE         = SIDE_A,
    parameter int          SEG_SHIFT_W0 = 20,
    parameter int          SEG_SHIFT_W1 = 36,
    parameter logic [15:0] VENDOR_ID    = 16'hFEDC,
    parameter logic [15:0] DEVICE_ID    = 16'h0B01
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_func_reset,
    input  logic                          i_event,
    input  logic                          i_fail,              // own side failed in the event
    input  logic                          i_fail_link,         // by link down or hot reset
    input  logic                          i_loc_valid,
    input  loc_req_t                      i_loc_req,
    input  logic                          i_loc_kept,          // held through an Initiate FLR
    output logic                          o_loc_release,
    output cfg_state_t                    o_cfg_state,
    output logic                          o_cpl_valid,
    output loc_tlp_t                      o_cpl_tlp,
    input  logic                          i_cpl_pop,
    output logic                          o_msg_valid,
    output loc_tlp_t                      o_msg_tlp,
    input  logic                          i_msg_pop,
    input  logic                          i_msg_chosen,        // message granted at the egress
    input  logic                          i_msg_started,
    input  logic                          i_unexp_valid,
    input  tlp_hdr_t                      i_unexp_hdr,
    input  logic                          i_pending,           // own reads outstanding far
    output logic       [TIMEOUT_US_W-1:0] o_timeout_us,
    output logic                          o_all_ones,
    input  logic                          i_cpl_chosen,        // local completion granted
    input  logic                          i_cpl_started,       // local completion header on TX
    output logic                          o_init_flr,
    output logic                          o_arm,
    output logic                          o_cause_clear,
    output logic                          o_dropped_clear,
    output logic       [  STALL_US_W-1:0] o_stall_timeout_us,
    input  logic       [            31:0] i_cont_status,
    input  logic       [            31:0] i_cont_cause,
    input  tlp_hdr_t                      i_cont_hdr,
    input  logic       [            31:0] i_cont_dropped,
    output logic       [             1:0] o_reg_write_en,
    output logic       [   BAR0_DW_W-1:0] o_reg_dw,
    output logic       [            63:0] o_reg_wdata,
    output logic       [   BAR0_DW_W-1:0] o_reg_read_dw,
    input  logic       [            63:0] i_reg_rdata
);

  localparam int ACCESS_DW = 2;

  // FUNCTION RESET
  // Configuration space and BAR0 registers take this reset, and the queues take the global one.
  // What the queues hold when the own side fails is dropped on the event instead.
  logic function_rst_n;
  logic drop;

  assign function_rst_n = i_rst_n && !i_func_reset;
  assign drop           = i_event && i_fail;

  // REQUEST FIELDS
  tlp_dw0_t                      req_dw0;
  tlp_cfg_dw2_t                  req_cfg_dw2;
  tlp_req_dw1_t                  req_dw1;
  logic         [BAR0_SHIFT-1:2] req_offset;  // low address bits of a memory request
  tlp_hdr_t                      error_hdr;

  assign req_dw0 = tlp_dw0_t'(i_loc_req.hdr[0]);
  assign req_dw1 = tlp_req_dw1_t'(i_loc_req.hdr[1]);
  assign req_cfg_dw2 = tlp_cfg_dw2_t'(i_loc_req.hdr[2]);
  assign req_offset = fmt_is_4dw(
      req_dw0.fmt
  ) ? i_loc_req.hdr[3][BAR0_SHIFT-1:2] : i_loc_req.hdr[2][BAR0_SHIFT-1:2];

  // A 3 DW header is logged with DW3 zero because the stream leaves that DW undefined
  function automatic tlp_hdr_t logged_hdr(input tlp_hdr_t hdr);
    tlp_hdr_t result;
    result = hdr;
    if (hdr[0][31:29] inside {FMT_3DW, FMT_3DW_DATA}) begin
      result[3] = '0;
    end
    return result;
  endfunction

  assign error_hdr = logged_hdr(i_loc_req.hdr);

  // STAGE 0 DECODE
  logic                   cfg_write;
  logic                   error;
  cause_e                 error_cause;
  logic   [ACCESS_DW-1:0] bar0_write_enable;
  logic                   need_cpl;
  logic   [          2:0] cpl_status;
  logic                   memory_read;
  logic                   atomic;

  // A request held through the reset of an Initiate FLR is only answered. Its write belongs
  // before the reset and its error would have been cleared by it.
  assign cfg_write = i_loc_valid && (i_loc_req.op == LOC_CFG_WRITE) && !i_loc_kept;
  assign error = i_loc_valid && (i_loc_req.op inside {LOC_REFUSE, LOC_CPL}) && !i_loc_kept;
  assign error_cause = (i_loc_req.op == LOC_CPL) ? CAUSE_UNEXPECTED_CPL : i_loc_req.cause;

  // A BAR0 DW is written only with all four byte enables set
  always_comb begin
    bar0_write_enable = '0;
    if (i_loc_valid && (i_loc_req.op == LOC_BAR0_WRITE)) begin
      bar0_write_enable[0] = i_loc_req.dw_valid[0] && (req_dw1.first_be == 4'hF);
      bar0_write_enable[1] = i_loc_req.dw_valid[1] && (req_dw1.last_be == 4'hF);
    end
  end

  always_comb begin
    need_cpl   = 1'b0;
    cpl_status = CPL_SC;
    case (i_loc_req.op)
      LOC_CFG_READ, LOC_CFG_WRITE, LOC_BAR0_READ: need_cpl = 1'b1;
      LOC_REFUSE: begin
        need_cpl   = i_loc_req.non_posted;
        cpl_status = i_loc_req.abort ? CPL_CA : CPL_UR;
      end
      LOC_BAR0_WRITE, LOC_CPL, LOC_MESSAGE: begin
      end
      default: begin
      end
    endcase
  end

  assign memory_read = (req_dw0.fmt inside {FMT_3DW, FMT_4DW}) &&
      (req_dw0.kind inside {TYPE_MEM, TYPE_MEM_LOCK});
  assign atomic = (req_dw0.fmt inside {FMT_3DW_DATA, FMT_4DW_DATA}) &&
      (req_dw0.kind inside {TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS});

  // MESSAGE BLOCK AND MSI-X REGION
  localparam logic [BAR0_DW_W-1:0] MSG_BLOCK_MASK = 12'hFC0;  // 256 bytes
  localparam logic [BAR0_DW_W-1:0] MSIX_REGION_MASK = 12'hC00;  // 4 KB

  function automatic logic message_dw(input logic [BAR0_DW_W-1:0] dw);
    return ((dw & MSG_BLOCK_MASK) == BAR0_MSG_DW) || ((dw & MSIX_REGION_MASK) == BAR0_MSIX_DW);
  endfunction

  logic [BAR0_DW_W-1:0] write_dw     [ACCESS_DW];
  logic [ACCESS_DW-1:0] reg_write_en;

  assign write_dw[0] = req_offset;
  assign write_dw[1] = req_offset + 1'b1;

  always_comb begin
    for (int d = 0; d < ACCESS_DW; d++) begin
      reg_write_en[d] = bar0_write_enable[d] && message_dw(write_dw[d]);
    end
  end

  // Register port writes leave one cycle after arrival, so a later read on the same RX, which
  // samples one cycle after its own arrival, sees them
  logic [ACCESS_DW-1:0] reg_write_en_r;
  logic [BAR0_DW_W-1:0] reg_dw_r;
  logic [         63:0] reg_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!function_rst_n) begin
      reg_write_en_r <= '0;
    end else begin
      reg_write_en_r <= reg_write_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reg_write_en != '0) begin
      reg_dw_r    <= req_offset;
      reg_wdata_r <= i_loc_req.data;
    end
  end

  assign o_reg_write_en = reg_write_en_r;
  assign o_reg_dw       = reg_dw_r;
  assign o_reg_wdata    = reg_wdata_r;

  // STAGE 1
  // Reads sample the registers one cycle after arrival, after every earlier request has been
  // applied and before any later one.
  logic                 cpl_valid_r;
  logic                 cpl_valid_nxt;
  logic                 cfg_read_r;
  logic                 has_data_r;
  logic [          2:0] status_r;
  logic [         15:0] requester_id_r;
  logic [          9:0] tag_r;
  logic [          2:0] tc_r;
  logic                 ido_r;
  logic                 ro_r;
  logic                 ns_r;
  logic [ LENGTH_W-1:0] length_r;
  logic [          3:0] first_be_r;
  logic [          3:0] last_be_r;
  logic [          6:2] address_r;
  logic                 memory_read_r;
  logic                 atomic_r;
  logic                 compare_swap_r;
  logic                 locked_r;
  logic [ CFG_DW_W-1:0] cfg_dw_r;
  logic [BAR0_DW_W-1:0] bar0_dw_r;
  logic [ACCESS_DW-1:0] table_hit_r;
  logic [         63:0] table_data_r;

  assign cpl_valid_nxt = i_loc_valid && need_cpl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else begin
      cpl_valid_r <= cpl_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_loc_valid) begin
      cfg_read_r     <= (i_loc_req.op == LOC_CFG_READ);
      has_data_r     <= i_loc_req.op inside {LOC_CFG_READ, LOC_BAR0_READ};
      status_r       <= cpl_status;
      requester_id_r <= req_dw1.requester_id;
      tag_r          <= {req_dw0.tag9, req_dw0.tag8, req_dw1.tag};
      tc_r           <= req_dw0.tc;
      ido_r          <= req_dw0.ido;
      ro_r           <= req_dw0.ro;
      ns_r           <= req_dw0.ns;
      length_r       <= req_dw0.length;
      first_be_r     <= req_dw1.first_be;
      last_be_r      <= req_dw1.last_be;
      address_r      <= req_offset[6:2];
      memory_read_r  <= memory_read;
      atomic_r       <= atomic;
      compare_swap_r <= (req_dw0.kind == TYPE_CAS);
      locked_r       <= memory_read && (req_dw0.kind == TYPE_MEM_LOCK);
      cfg_dw_r       <= req_cfg_dw2.register_dw;
      bar0_dw_r      <= req_offset;
      table_hit_r    <= i_loc_req.table_hit;
      table_data_r   <= i_loc_req.data;
    end
  end

  // CONFIGURATION SPACE
  logic [31:0] space_read_data;
  logic        err_cor;
  logic        err_nonfatal;
  logic        err_fatal;
  logic        err_unsupported;
  logic        err_abort;
  logic        raise_cor;
  logic        raise_nonfatal;
  logic        raise_fatal;
  logic        system_error_sent;
  logic        init_flr_write;

  tnb_cfg_space #(
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1),
      .VENDOR_ID   (VENDOR_ID),
      .DEVICE_ID   (DEVICE_ID)
  ) u_space (
      .i_clk              (i_clk),
      .i_rst_n            (function_rst_n),
      .i_write            (cfg_write),
      .i_write_dw         (req_cfg_dw2.register_dw),
      .i_write_be         (req_dw1.first_be),
      .i_write_data       (i_loc_req.data[31:0]),
      .i_write_bus_device ({req_cfg_dw2.bus, req_cfg_dw2.device}),
      .i_read_dw          (cfg_dw_r),
      .o_read_data        (space_read_data),
      .i_err_cor          (err_cor),
      .i_err_nonfatal     (err_nonfatal),
      .i_err_fatal        (err_fatal),
      .i_err_unsupported  (err_unsupported),
      .i_err_abort        (err_abort),
      .i_system_error_sent(system_error_sent),
      .i_pending          (i_pending),
      .o_raise_cor        (raise_cor),
      .o_raise_nonfatal   (raise_nonfatal),
      .o_raise_fatal      (raise_fatal),
      .o_init_flr_write   (init_flr_write),
      .o_cfg_state        (o_cfg_state)
  );

  // BAR0 GENERAL BLOCK
  logic [63:0] regs_read_data;

  tnb_cfg_regs #(
      .SIDE        (SIDE),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (function_rst_n),
      .i_error           (error),
      .i_error_cause     (error_cause),
      .i_error_hdr       (error_hdr),
      .i_unexp_valid     (i_unexp_valid),
      .i_unexp_hdr       (logged_hdr(i_unexp_hdr)),
      .i_write_enable    (bar0_write_enable),
      .i_write_dw        (req_offset),
      .i_write_data      (i_loc_req.data),
      .i_read_dw         (bar0_dw_r),
      .o_read_data       (regs_read_data),
      .o_err_cor         (err_cor),
      .o_err_nonfatal    (err_nonfatal),
      .o_err_fatal       (err_fatal),
      .o_err_unsupported (err_unsupported),
      .o_err_abort       (err_abort),
      .o_timeout_us      (o_timeout_us),
      .o_all_ones        (o_all_ones),
      .o_stall_timeout_us(o_stall_timeout_us),
      .o_arm             (o_arm),
      .o_cause_clear     (o_cause_clear),
      .o_dropped_clear   (o_dropped_clear),
      .i_cont_status     (i_cont_status),
      .i_cont_cause      (i_cont_cause),
      .i_cont_hdr        (i_cont_hdr),
      .i_cont_dropped    (i_cont_dropped)
  );

  // READ DATA
  logic [         63:0] read_data;
  logic [BAR0_DW_W-1:0] read_dw   [ACCESS_DW];

  assign read_dw[0]    = bar0_dw_r;
  assign read_dw[1]    = bar0_dw_r + 1'b1;

  // The message registers decode the index in the arrival cycle and answer in the next
  assign o_reg_read_dw = req_offset;

  always_comb begin
    read_data = '0;
    if (cfg_read_r) begin
      read_data[31:0] = space_read_data;
    end else begin
      for (int d = 0; d < ACCESS_DW; d++) begin
        if (table_hit_r[d]) begin
          read_data[32*d+:32] = table_data_r[32*d+:32];
        end else if (message_dw(read_dw[d])) begin
          read_data[32*d+:32] = i_reg_rdata[32*d+:32];
        end else begin
          read_data[32*d+:32] = regs_read_data[32*d+:32];
        end
      end
    end
  end

  // INITIATE FUNCTION LEVEL RESET
  // Local completions leave in order, so the write's own completion is the one that starts after
  // every completion accepted before it. In flight counts completions from acceptance until their
  // header starts. A drop leaves only the completions it spares.
  localparam int FLIGHT_W = $clog2(2 * LOCAL_CPL_DEPTH + 1);

  logic [FLIGHT_W-1:0] in_flight_r;
  logic [FLIGHT_W-1:0] in_flight_nxt;
  logic                flr_wait_r;
  logic                flr_wait_nxt;
  logic [FLIGHT_W-1:0] flr_ahead_r;  // completions to start before the write's own
  logic [FLIGHT_W-1:0] flr_ahead_nxt;
  logic                flr_started;
  logic                init_flr_r;
  logic                flr_event_r;  // the event of this reset is acted on now
  logic                behind_flr;  // a request now is covered by the waiting reset
  logic                flr_covered;
  logic                covered_r;  // stage 1 of a covered request
  logic [FLIGHT_W-1:0] covered_count_r;  // covered completions accepted
  logic [FLIGHT_W-1:0] covered_count_nxt;
  logic                drop_spare;
  logic                held_r;  // stage 1 of a request held by rx through the reset
  logic [        15:0] held_id_r;  // ID from before the reset
  logic [         1:0] chosen_r;  // granted at the egress, header not started
  logic [         1:0] chosen_nxt;

  assign flr_started = flr_wait_r && i_cpl_started && (flr_ahead_r == '0);

  // Every request after the Initiate FLR write, up to the cycle before its event, is covered by
  // that reset. Its completion is held in the queue through the event and sent after the reset,
  // and a covered Initiate FLR write starts no reset of its own.
  assign behind_flr  = flr_wait_r || init_flr_r;
  assign flr_covered = init_flr_write && behind_flr;

  // Only the event of this reset spares the covered completions. A link down or hot reset in the
  // same cycle drops them with the rest, because the host will not see them.
  assign drop_spare  = drop && flr_event_r && !i_fail_link;

  // A completion the egress granted before a drop is still sent unless the link went down, so it
  // stays in flight through the drop. The egress grants nothing in the event cycle.
  always_comb begin
    covered_count_nxt = covered_count_r + FLIGHT_W'(cpl_valid_nxt && behind_flr);
    in_flight_nxt     = in_flight_r + FLIGHT_W'(cpl_valid_nxt) - FLIGHT_W'(i_cpl_started);
    chosen_nxt        = chosen_r + 2'(i_cpl_chosen) - 2'(i_cpl_started);
    if (drop) begin
      covered_count_nxt = '0;
      if (i_fail_link) begin
        chosen_nxt = '0;
      end
      in_flight_nxt     = (drop_spare ? covered_count_r : '0) +
          (i_fail_link ? '0 : FLIGHT_W'(chosen_r - 2'(i_cpl_started)));
    end
  end

  always_comb begin
    flr_wait_nxt  = flr_wait_r;
    flr_ahead_nxt = flr_ahead_r;
    if (flr_started) begin
      flr_wait_nxt = 1'b0;
    end else if (flr_wait_r && i_cpl_started) begin
      flr_ahead_nxt = flr_ahead_r - 1'b1;
    end
    if (init_flr_write && !flr_covered) begin
      flr_wait_nxt  = 1'b1;
      flr_ahead_nxt = in_flight_r - FLIGHT_W'(i_cpl_started);
    end
    if (drop) begin
      flr_wait_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r     <= '0;
      covered_count_r <= '0;
      chosen_r        <= '0;
    end else begin
      in_flight_r     <= in_flight_nxt;
      covered_count_r <= covered_count_nxt;
      chosen_r        <= chosen_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_loc_valid) begin
      covered_r <= behind_flr;
      held_r    <= i_loc_kept;
    end
  end

  // Requests that rx held through the reset arrive after it, when the ID is already cleared
  always_ff @(posedge i_clk) begin
    if (drop_spare) begin
      held_id_r <= o_cfg_state.id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!function_rst_n) begin
      flr_wait_r  <= 1'b0;
      flr_ahead_r <= '0;
      init_flr_r  <= 1'b0;
      flr_event_r <= 1'b0;
    end else begin
      flr_wait_r  <= flr_wait_nxt;
      flr_ahead_r <= flr_ahead_nxt;
      init_flr_r  <= flr_started && !drop;
      flr_event_r <= init_flr_r && !drop;
    end
  end

  assign o_init_flr = init_flr_r;

  // COMPLETIONS AND MESSAGES
  tnb_cfg_cplq u_cplq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_drop             (drop),
      .i_drop_spare       (drop_spare),
      .i_drop_link        (drop && i_fail_link),
      .i_hold             (i_func_reset),
      .i_push_next        (cpl_valid_nxt),
      .i_push             (cpl_valid_r),
      .i_push_requester_id(requester_id_r),
      .i_push_tag         (tag_r),
      .i_push_tc          (tc_r),
      .i_push_ido         (ido_r),
      .i_push_ro          (ro_r),
      .i_push_ns          (ns_r),
      .i_push_length      (length_r),
      .i_push_first_be    (first_be_r),
      .i_push_last_be     (last_be_r),
      .i_push_address     (address_r),
      .i_push_memory_read (memory_read_r),
      .i_push_atomic      (atomic_r),
      .i_push_compare_swap(compare_swap_r),
      .i_push_locked      (locked_r),
      .i_push_status      (status_r),
      .i_push_has_data    (has_data_r),
      .i_push_keep        (covered_r),
      .i_push_fixed_id    (covered_r || held_r),
      .i_push_id          (held_r ? held_id_r : o_cfg_state.id),
      .i_push_data        (read_data),
      .i_id               (o_cfg_state.id),
      .o_cpl_valid        (o_cpl_valid),
      .o_cpl_tlp          (o_cpl_tlp),
      .i_cpl_pop          (i_cpl_pop),
      .o_loc_release      (o_loc_release),
      .i_raise_cor        (raise_cor),
      .i_raise_nonfatal   (raise_nonfatal),
      .i_raise_fatal      (raise_fatal),
      .o_msg_valid        (o_msg_valid),
      .o_msg_tlp          (o_msg_tlp),
      .i_msg_pop          (i_msg_pop),
      .i_msg_chosen       (i_msg_chosen),
      .i_msg_started      (i_msg_started),
      .o_system_error_sent(system_error_sent)
  );

  // UNUSED BITS
  // Reserved fields, and header bits that a local answer neither checks nor echoes
  (* maybe_unused *) logic unused_bits;

  assign unused_bits = ^{req_dw0, req_cfg_dw2};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_loc_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_loc_valid));

  a_loc_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loc_valid |-> !$isunknown(
      {i_loc_req.op, i_loc_req.cause, i_loc_req.non_posted}
  ));

  a_loc_op_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid |-> i_loc_req.op inside {LOC_CFG_READ, LOC_CFG_WRITE, LOC_BAR0_READ,
          LOC_BAR0_WRITE, LOC_REFUSE, LOC_CPL, LOC_MESSAGE});

  a_loc_cpl_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid && (i_loc_req.op == LOC_CPL) |-> i_loc_req.cause == CAUSE_UNEXPECTED_CPL);

  a_refuse_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid && (i_loc_req.op == LOC_REFUSE) |->
      !(i_loc_req.cause inside {CAUSE_NONE, CAUSE_UNEXPECTED_CPL}));

  a_malformed_no_cpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid && (i_loc_req.op == LOC_REFUSE) && (i_loc_req.cause == CAUSE_MALFORMED) |->
      !i_loc_req.non_posted);

  a_bar0_access_dw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid && (i_loc_req.op inside {LOC_BAR0_READ, LOC_BAR0_WRITE}) |->
      i_loc_req.dw_valid inside {2'b01, 2'b11});

  a_release_covers_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_pop |-> o_loc_release);

  a_fail_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail |-> i_event);

  a_started_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_started |-> in_flight_r != '0);

  a_in_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r <= FLIGHT_W'(2 * LOCAL_CPL_DEPTH));

  a_flr_ahead_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flr_wait_r |-> flr_ahead_r < in_flight_r);

  a_init_flr_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_flr |-> $past(
      i_cpl_started && flr_wait_r && flr_ahead_r == '0
  ));

  a_init_flr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_flr |=> !o_init_flr);

  a_no_flr_after_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |=> !flr_wait_r && !o_init_flr);

  a_fail_link_with_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_link |-> i_fail);

  // The reset of an Initiate FLR is the event acted on two cycles after its completion started
  a_flr_event_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flr_event_r |-> drop);

  a_covered_starts_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flr_covered && !i_func_reset |=> flr_wait_r == $past(
      flr_wait_r && !flr_started && !drop
  ));

  a_covered_before_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      covered_count_r != '0 |-> flr_wait_r || init_flr_r || flr_event_r);

  // At most three granted and not started: two in the TX register slice and one chosen to follow
  a_chosen_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) FLIGHT_W'(chosen_r) <= in_flight_r);

  a_started_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_started |-> chosen_r != '0);

  a_chosen_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cpl_chosen |-> chosen_r < 2'd3 || i_cpl_started);

  a_no_choice_at_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !i_cpl_chosen);

  a_covered_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) covered_count_r <= in_flight_r);

  // Held requests come only after the reset whose event spared the covered completions
  logic sva_spared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_spared_r <= 1'b0;
    end else if (drop) begin
      sva_spared_r <= drop_spare;
    end
  end

  a_held_after_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid && i_loc_kept |-> sva_spared_r && !i_func_reset && !behind_flr);

  a_held_is_configuration :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loc_valid && i_loc_kept |-> i_loc_req.op inside {LOC_CFG_READ, LOC_CFG_WRITE, LOC_REFUSE});

  a_reg_write_message_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_reg_write_en[0] |-> message_dw(
      o_reg_dw
  )) and(o_reg_write_en[1] |-> message_dw(
      o_reg_dw + 1'b1
  )));

  a_reg_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_reg_write_en));

  a_cont_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_func_reset, i_event, i_fail, i_fail_link, i_cpl_started}
  ));

  a_unexp_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_unexp_valid));

  a_unexp_is_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unexp_valid |-> i_unexp_hdr[0][28:24] inside {TYPE_CPL, TYPE_CPL_LOCK});
`endif

endmodule
