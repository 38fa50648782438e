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
    input  logic                          i_loc_valid,
    input  loc_req_t                      i_loc_req,
    output logic                          o_loc_release,
    output cfg_state_t                    o_cfg_state,
    output logic                          o_cpl_valid,
    output loc_tlp_t                      o_cpl_tlp,
    input  logic                          i_cpl_pop,
    output logic                          o_msg_valid,
    output loc_tlp_t                      o_msg_tlp,
    input  logic                          i_msg_pop,
    input  logic                          i_msg_started,
    input  logic                          i_unexp_valid,
    input  tlp_hdr_t                      i_unexp_hdr,
    output logic       [TIMEOUT_US_W-1:0] o_timeout_us,
    output logic                          o_all_ones
);

  localparam int ACCESS_DW = 2;

  // FUNCTION RESET
  // Configuration space and BAR0 registers take this reset, and the queues take the global one
  logic function_rst_n;

  assign function_rst_n = i_rst_n;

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

  assign cfg_write = i_loc_valid && (i_loc_req.op == LOC_CFG_WRITE);
  assign error = i_loc_valid && (i_loc_req.op inside {LOC_REFUSE, LOC_CPL});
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

  // STAGE 1
  // Reads sample the registers one cycle after arrival, after every earlier request has been
  // applied and before any later one.
  logic                 cpl_valid_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else begin
      cpl_valid_r <= i_loc_valid && need_cpl;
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
      .o_raise_cor        (raise_cor),
      .o_raise_nonfatal   (raise_nonfatal),
      .o_raise_fatal      (raise_fatal),
      .o_cfg_state        (o_cfg_state)
  );

  // BAR0 GENERAL BLOCK
  logic [63:0] regs_read_data;

  tnb_cfg_regs #(
      .SIDE        (SIDE),
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (function_rst_n),
      .i_error          (error),
      .i_error_cause    (error_cause),
      .i_error_hdr      (error_hdr),
      .i_unexp_valid    (i_unexp_valid),
      .i_unexp_hdr      (logged_hdr(i_unexp_hdr)),
      .i_write_enable   (bar0_write_enable),
      .i_write_dw       (req_offset),
      .i_write_data     (i_loc_req.data),
      .i_read_dw        (bar0_dw_r),
      .o_read_data      (regs_read_data),
      .o_err_cor        (err_cor),
      .o_err_nonfatal   (err_nonfatal),
      .o_err_fatal      (err_fatal),
      .o_err_unsupported(err_unsupported),
      .o_err_abort      (err_abort),
      .o_timeout_us     (o_timeout_us),
      .o_all_ones       (o_all_ones)
  );

  // READ DATA
  logic [63:0] read_data;

  always_comb begin
    read_data = '0;
    if (cfg_read_r) begin
      read_data[31:0] = space_read_data;
    end else begin
      for (int d = 0; d < ACCESS_DW; d++) begin
        read_data[32*d+:32] = table_hit_r[d] ? table_data_r[32*d+:32] : regs_read_data[32*d+:32];
      end
    end
  end

  // COMPLETIONS AND MESSAGES
  tnb_cfg_cplq u_cplq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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

  a_release_is_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loc_release == i_cpl_pop);

  a_unexp_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_unexp_valid));

  a_unexp_is_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unexp_valid |-> i_unexp_hdr[0][28:24] inside {TYPE_CPL, TYPE_CPL_LOCK});
`endif

endmodule
