// Type 0 configuration space of one side with its BARs, capabilities and error status.
module tnb_cfg_space
  import tnb_pkg::*;
#(
    parameter int          SEG_SHIFT_W0 = 20,
    parameter int          SEG_SHIFT_W1 = 36,
    parameter logic [15:0] VENDOR_ID    = 16'hFEDC,
    parameter logic [15:0] DEVICE_ID    = 16'h0B01
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_write,
    input  logic       [CFG_DW_W-1:0] i_write_dw,
    input  logic       [         3:0] i_write_be,
    input  logic       [        31:0] i_write_data,
    input  logic       [        12:0] i_write_bus_device,
    input  logic       [CFG_DW_W-1:0] i_read_dw,
    output logic       [        31:0] o_read_data,
    input  logic                      i_err_cor,
    input  logic                      i_err_nonfatal,
    input  logic                      i_err_fatal,
    input  logic                      i_err_unsupported,
    input  logic                      i_err_abort,
    input  logic                      i_system_error_sent,
    input  logic                      i_pending,            // Transactions Pending
    output logic                      o_raise_cor,
    output logic                      o_raise_nonfatal,
    output logic                      o_raise_fatal,
    output logic                      o_init_flr_write,     // Initiate FLR written to 1
    output cfg_state_t                o_cfg_state
);

  // REGISTER NUMBERS
  localparam logic [CFG_DW_W-1:0] REG_ID = 10'd0;  // 0x00
  localparam logic [CFG_DW_W-1:0] REG_COMMAND = 10'd1;  // 0x04
  localparam logic [CFG_DW_W-1:0] REG_CLASS = 10'd2;  // 0x08
  localparam logic [CFG_DW_W-1:0] REG_BAR0_LO = 10'd4;  // 0x10
  localparam logic [CFG_DW_W-1:0] REG_BAR0_HI = 10'd5;  // 0x14
  localparam logic [CFG_DW_W-1:0] REG_BAR2_LO = 10'd6;  // 0x18
  localparam logic [CFG_DW_W-1:0] REG_BAR2_HI = 10'd7;  // 0x1C
  localparam logic [CFG_DW_W-1:0] REG_BAR4_LO = 10'd8;  // 0x20
  localparam logic [CFG_DW_W-1:0] REG_BAR4_HI = 10'd9;  // 0x24
  localparam logic [CFG_DW_W-1:0] REG_SUBSYSTEM = 10'd11;  // 0x2C
  localparam logic [CFG_DW_W-1:0] REG_CAP_POINTER = 10'd13;  // 0x34
  localparam logic [CFG_DW_W-1:0] REG_INTERRUPT = 10'd15;  // 0x3C
  localparam logic [CFG_DW_W-1:0] REG_PM_CAP = 10'd16;  // 0x40
  localparam logic [CFG_DW_W-1:0] REG_PM_CSR = 10'd17;  // 0x44
  localparam logic [CFG_DW_W-1:0] REG_MSIX_CAP = 10'd20;  // 0x50
  localparam logic [CFG_DW_W-1:0] REG_MSIX_TABLE = 10'd21;  // 0x54
  localparam logic [CFG_DW_W-1:0] REG_MSIX_PBA = 10'd22;  // 0x58
  localparam logic [CFG_DW_W-1:0] REG_PCIE_CAP = 10'd28;  // 0x70
  localparam logic [CFG_DW_W-1:0] REG_DEV_CAP = 10'd29;  // 0x74
  localparam logic [CFG_DW_W-1:0] REG_DEV_CONTROL = 10'd30;  // 0x78
  localparam logic [CFG_DW_W-1:0] REG_LINK_CAP = 10'd31;  // 0x7C
  localparam logic [CFG_DW_W-1:0] REG_LINK_CONTROL = 10'd32;  // 0x80

  // CONSTANT REGISTERS
  localparam logic [31:0] CLASS_REVISION = 32'h0680_0001;
  localparam logic [31:0] CAP_POINTER = 32'h0000_0040;
  localparam logic [31:0] PM_CAP = 32'h0003_5001;  // PMC version 3, next 0x50
  localparam logic [31:0] MSIX_CAP = 32'h001F_7011;  // 32 vectors, next 0x70
  localparam logic [31:0] MSIX_TABLE = 32'h0000_3000;  // BIR 0
  localparam logic [31:0] MSIX_PBA = 32'h0000_3800;  // BIR 0
  localparam logic [31:0] PCIE_CAP = 32'h0002_0010;  // version 2, endpoint, next 0
  localparam logic [31:0] DEV_CAP = 32'h1000_0021;  // FLR, extended tag, MPS 256
  localparam logic [31:0] LINK_CAP = 32'h0000_0085;  // 32 GT/s, x8
  localparam logic [31:0] LINK_STATUS = 32'h0085_0000;  // 32 GT/s, x8

  // COMMAND AND STATUS BITS
  localparam int CMD_MEMORY = 1;
  localparam int CMD_MASTER = 2;
  localparam int CMD_PARITY = 6;
  localparam int CMD_SERR = 8;
  localparam int CMD_INTX_DISABLE = 10;
  localparam int STS_CAP_LIST = 20;
  localparam int STS_TARGET_ABORT = 27;
  localparam int STS_SYSTEM_ERROR = 30;

  // PMCSR FIELDS
  localparam int PM_STATE_LSB = 0;
  localparam int PM_NO_SOFT_RESET = 3;
  localparam logic [1:0] PM_D0 = 2'b00;
  localparam logic [1:0] PM_D3HOT = 2'b11;

  // MSI-X MESSAGE CONTROL BITS
  localparam int MSIX_MASK = 30;
  localparam int MSIX_ENABLE = 31;

  // DEVICE CONTROL AND STATUS FIELDS
  localparam int DEV_COR_REPORT = 0;
  localparam int DEV_NONFATAL_REPORT = 1;
  localparam int DEV_FATAL_REPORT = 2;
  localparam int DEV_UR_REPORT = 3;
  localparam int DEV_RO_ENABLE = 4;
  localparam int DEV_MPS_LSB = 5;
  localparam int DEV_EXT_TAG = 8;
  localparam int DEV_NS_ENABLE = 11;
  localparam int DEV_MRRS_LSB = 12;
  localparam int DEV_INIT_FLR = 15;
  localparam int DEV_COR_DETECTED = 16;
  localparam int DEV_NONFATAL_DETECTED = 17;
  localparam int DEV_FATAL_DETECTED = 18;
  localparam int DEV_UR_DETECTED = 19;
  localparam int DEV_PENDING = 21;
  localparam logic [2:0] MPS_RESET = 3'b000;
  localparam logic [2:0] MRRS_RESET = 3'b010;

  // BAR LAYOUT
  localparam int BAR2_SHIFT = SEG_SHIFT_W0 + SEG_IDX_W;
  localparam int BAR4_SHIFT = SEG_SHIFT_W1 + SEG_IDX_W;
  localparam logic [63:0] BAR2_MASK = ~((64'd1 << BAR2_SHIFT) - 64'd1);
  localparam logic [63:0] BAR4_MASK = ~((64'd1 << BAR4_SHIFT) - 64'd1);
  localparam logic [3:0] BAR_MEM64 = 4'b0100;
  localparam logic [3:0] BAR_MEM64_PREFETCH = 4'b1100;

  // WRITE ENABLES
  function automatic logic [31:0] be_bits(input logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  // STATE
  logic                 mem_enable_r;
  logic                 mem_enable_nxt;
  logic                 master_enable_r;
  logic                 master_enable_nxt;
  logic                 parity_response_r;
  logic                 parity_response_nxt;
  logic                 serr_enable_r;
  logic                 serr_enable_nxt;
  logic                 intx_disable_r;
  logic                 intx_disable_nxt;
  logic                 target_abort_r;
  logic                 target_abort_nxt;
  logic                 system_error_r;
  logic                 system_error_nxt;
  logic [63:BAR0_SHIFT] bar0_r;
  logic [63:BAR0_SHIFT] bar0_nxt;
  logic [         63:0] bar2_r;
  logic [         63:0] bar2_nxt;
  logic [         63:0] bar4_r;
  logic [         63:0] bar4_nxt;
  logic [          7:0] interrupt_line_r;
  logic [          7:0] interrupt_line_nxt;
  logic [          1:0] power_state_r;
  logic [          1:0] power_state_nxt;
  logic                 msix_enable_r;
  logic                 msix_enable_nxt;
  logic                 msix_mask_r;
  logic                 msix_mask_nxt;
  logic                 cor_report_r;
  logic                 cor_report_nxt;
  logic                 nonfatal_report_r;
  logic                 nonfatal_report_nxt;
  logic                 fatal_report_r;
  logic                 fatal_report_nxt;
  logic                 ur_report_r;
  logic                 ur_report_nxt;
  logic                 ro_enable_r;
  logic                 ro_enable_nxt;
  logic [          2:0] mps_r;
  logic [          2:0] mps_nxt;
  logic                 ext_tag_r;
  logic                 ext_tag_nxt;
  logic                 ns_enable_r;
  logic                 ns_enable_nxt;
  logic [          2:0] mrrs_r;
  logic [          2:0] mrrs_nxt;
  logic                 cor_detected_r;
  logic                 cor_detected_nxt;
  logic                 nonfatal_detected_r;
  logic                 nonfatal_detected_nxt;
  logic                 fatal_detected_r;
  logic                 fatal_detected_nxt;
  logic                 ur_detected_r;
  logic                 ur_detected_nxt;
  logic [         12:0] bus_device_r;
  logic [         12:0] bus_device_nxt;

  // REGISTER IMAGES
  logic [         31:0] command_image;
  logic [         31:0] bar0_lo_image;
  logic [         31:0] bar0_hi_image;
  logic [         31:0] bar2_lo_image;
  logic [         31:0] bar2_hi_image;
  logic [         31:0] bar4_lo_image;
  logic [         31:0] bar4_hi_image;
  logic [         31:0] interrupt_image;
  logic [         31:0] pm_csr_image;
  logic [         31:0] msix_image;
  logic [         31:0] dev_control_image;

  always_comb begin
    command_image                   = '0;
    command_image[CMD_MEMORY]       = mem_enable_r;
    command_image[CMD_MASTER]       = master_enable_r;
    command_image[CMD_PARITY]       = parity_response_r;
    command_image[CMD_SERR]         = serr_enable_r;
    command_image[CMD_INTX_DISABLE] = intx_disable_r;
    command_image[STS_CAP_LIST]     = 1'b1;
    command_image[STS_TARGET_ABORT] = target_abort_r;
    command_image[STS_SYSTEM_ERROR] = system_error_r;
  end

  assign bar0_lo_image   = {bar0_r[31:BAR0_SHIFT], {(BAR0_SHIFT - 4) {1'b0}}, BAR_MEM64};
  assign bar0_hi_image   = bar0_r[63:32];
  assign bar2_lo_image   = bar2_r[31:0] | {28'd0, BAR_MEM64_PREFETCH};
  assign bar2_hi_image   = bar2_r[63:32];
  assign bar4_lo_image   = bar4_r[31:0] | {28'd0, BAR_MEM64_PREFETCH};
  assign bar4_hi_image   = bar4_r[63:32];
  assign interrupt_image = {24'd0, interrupt_line_r};

  always_comb begin
    pm_csr_image                             = '0;
    pm_csr_image[PM_STATE_LSB+:2]            = power_state_r;
    pm_csr_image[PM_NO_SOFT_RESET]           = 1'b1;

    msix_image                               = MSIX_CAP;
    msix_image[MSIX_MASK]                    = msix_mask_r;
    msix_image[MSIX_ENABLE]                  = msix_enable_r;

    dev_control_image                        = '0;
    dev_control_image[DEV_COR_REPORT]        = cor_report_r;
    dev_control_image[DEV_NONFATAL_REPORT]   = nonfatal_report_r;
    dev_control_image[DEV_FATAL_REPORT]      = fatal_report_r;
    dev_control_image[DEV_UR_REPORT]         = ur_report_r;
    dev_control_image[DEV_RO_ENABLE]         = ro_enable_r;
    dev_control_image[DEV_MPS_LSB+:3]        = mps_r;
    dev_control_image[DEV_EXT_TAG]           = ext_tag_r;
    dev_control_image[DEV_NS_ENABLE]         = ns_enable_r;
    dev_control_image[DEV_MRRS_LSB+:3]       = mrrs_r;
    dev_control_image[DEV_COR_DETECTED]      = cor_detected_r;
    dev_control_image[DEV_NONFATAL_DETECTED] = nonfatal_detected_r;
    dev_control_image[DEV_FATAL_DETECTED]    = fatal_detected_r;
    dev_control_image[DEV_UR_DETECTED]       = ur_detected_r;
    dev_control_image[DEV_PENDING]           = i_pending;
  end

  // WRITES
  logic [31:0] write_enable;  // per bit, from the byte enables
  logic [31:0] write_set;  // bits written as one, for RW1C

  assign write_enable = be_bits(i_write_be);
  assign write_set    = write_enable & i_write_data;

  always_comb begin
    mem_enable_nxt        = mem_enable_r;
    master_enable_nxt     = master_enable_r;
    parity_response_nxt   = parity_response_r;
    serr_enable_nxt       = serr_enable_r;
    intx_disable_nxt      = intx_disable_r;
    target_abort_nxt      = target_abort_r;
    system_error_nxt      = system_error_r;
    bar0_nxt              = bar0_r;
    bar2_nxt              = bar2_r;
    bar4_nxt              = bar4_r;
    interrupt_line_nxt    = interrupt_line_r;
    power_state_nxt       = power_state_r;
    msix_enable_nxt       = msix_enable_r;
    msix_mask_nxt         = msix_mask_r;
    cor_report_nxt        = cor_report_r;
    nonfatal_report_nxt   = nonfatal_report_r;
    fatal_report_nxt      = fatal_report_r;
    ur_report_nxt         = ur_report_r;
    ro_enable_nxt         = ro_enable_r;
    mps_nxt               = mps_r;
    ext_tag_nxt           = ext_tag_r;
    ns_enable_nxt         = ns_enable_r;
    mrrs_nxt              = mrrs_r;
    cor_detected_nxt      = cor_detected_r;
    nonfatal_detected_nxt = nonfatal_detected_r;
    fatal_detected_nxt    = fatal_detected_r;
    ur_detected_nxt       = ur_detected_r;
    bus_device_nxt        = bus_device_r;

    if (i_write) begin
      bus_device_nxt = i_write_bus_device;

      case (i_write_dw)
        REG_COMMAND: begin
          if (write_enable[CMD_MEMORY]) begin
            mem_enable_nxt = i_write_data[CMD_MEMORY];
          end
          if (write_enable[CMD_MASTER]) begin
            master_enable_nxt = i_write_data[CMD_MASTER];
          end
          if (write_enable[CMD_PARITY]) begin
            parity_response_nxt = i_write_data[CMD_PARITY];
          end
          if (write_enable[CMD_SERR]) begin
            serr_enable_nxt = i_write_data[CMD_SERR];
          end
          if (write_enable[CMD_INTX_DISABLE]) begin
            intx_disable_nxt = i_write_data[CMD_INTX_DISABLE];
          end
          target_abort_nxt = target_abort_r && !write_set[STS_TARGET_ABORT];
          system_error_nxt = system_error_r && !write_set[STS_SYSTEM_ERROR];
        end
        REG_BAR0_LO: begin
          for (int b = BAR0_SHIFT; b < 32; b++) begin
            if (write_enable[b]) begin
              bar0_nxt[b] = i_write_data[b];
            end
          end
        end
        REG_BAR0_HI: begin
          for (int b = 0; b < 32; b++) begin
            if (write_enable[b]) begin
              bar0_nxt[32+b] = i_write_data[b];
            end
          end
        end
        REG_BAR2_LO: begin
          for (int b = 0; b < 32; b++) begin
            if (write_enable[b] && BAR2_MASK[b]) begin
              bar2_nxt[b] = i_write_data[b];
            end
          end
        end
        REG_BAR2_HI: begin
          for (int b = 0; b < 32; b++) begin
            if (write_enable[b] && BAR2_MASK[32+b]) begin
              bar2_nxt[32+b] = i_write_data[b];
            end
          end
        end
        REG_BAR4_LO: begin
          for (int b = 0; b < 32; b++) begin
            if (write_enable[b] && BAR4_MASK[b]) begin
              bar4_nxt[b] = i_write_data[b];
            end
          end
        end
        REG_BAR4_HI: begin
          for (int b = 0; b < 32; b++) begin
            if (write_enable[b] && BAR4_MASK[32+b]) begin
              bar4_nxt[32+b] = i_write_data[b];
            end
          end
        end
        REG_INTERRUPT: begin
          if (write_enable[0]) begin
            interrupt_line_nxt = i_write_data[7:0];
          end
        end
        REG_PM_CSR: begin
          // D1 and D2 are not supported, so a write of either leaves the state as it was
          if (write_enable[PM_STATE_LSB] &&
              i_write_data[PM_STATE_LSB+:2] inside {PM_D0, PM_D3HOT}) begin
            power_state_nxt = i_write_data[PM_STATE_LSB+:2];
          end
        end
        REG_MSIX_CAP: begin
          if (write_enable[MSIX_MASK]) begin
            msix_mask_nxt = i_write_data[MSIX_MASK];
          end
          if (write_enable[MSIX_ENABLE]) begin
            msix_enable_nxt = i_write_data[MSIX_ENABLE];
          end
        end
        REG_DEV_CONTROL: begin
          if (write_enable[DEV_COR_REPORT]) begin
            cor_report_nxt      = i_write_data[DEV_COR_REPORT];
            nonfatal_report_nxt = i_write_data[DEV_NONFATAL_REPORT];
            fatal_report_nxt    = i_write_data[DEV_FATAL_REPORT];
            ur_report_nxt       = i_write_data[DEV_UR_REPORT];
            ro_enable_nxt       = i_write_data[DEV_RO_ENABLE];
            mps_nxt             = i_write_data[DEV_MPS_LSB+:3];
          end
          if (write_enable[DEV_EXT_TAG]) begin
            ext_tag_nxt   = i_write_data[DEV_EXT_TAG];
            ns_enable_nxt = i_write_data[DEV_NS_ENABLE];
            mrrs_nxt      = i_write_data[DEV_MRRS_LSB+:3];
          end
          cor_detected_nxt      = cor_detected_r && !write_set[DEV_COR_DETECTED];
          nonfatal_detected_nxt = nonfatal_detected_r && !write_set[DEV_NONFATAL_DETECTED];
          fatal_detected_nxt    = fatal_detected_r && !write_set[DEV_FATAL_DETECTED];
          ur_detected_nxt       = ur_detected_r && !write_set[DEV_UR_DETECTED];
        end
        default: begin
        end
      endcase
    end

    // Only an unexpected completion can meet a write in one cycle, and its status bit wins
    if (i_err_cor) begin
      cor_detected_nxt = 1'b1;
    end
    if (i_err_nonfatal) begin
      nonfatal_detected_nxt = 1'b1;
    end
    if (i_err_fatal) begin
      fatal_detected_nxt = 1'b1;
    end
    if (i_err_unsupported) begin
      ur_detected_nxt = 1'b1;
    end
    if (i_err_abort) begin
      target_abort_nxt = 1'b1;
    end

    // A message leaves independently of the request stream, and a set wins over a clear
    if (i_system_error_sent && serr_enable_r) begin
      system_error_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_enable_r        <= 1'b0;
      master_enable_r     <= 1'b0;
      parity_response_r   <= 1'b0;
      serr_enable_r       <= 1'b0;
      intx_disable_r      <= 1'b0;
      target_abort_r      <= 1'b0;
      system_error_r      <= 1'b0;
      bar0_r              <= '0;
      bar2_r              <= '0;
      bar4_r              <= '0;
      interrupt_line_r    <= '0;
      power_state_r       <= PM_D0;
      msix_enable_r       <= 1'b0;
      msix_mask_r         <= 1'b0;
      cor_report_r        <= 1'b0;
      nonfatal_report_r   <= 1'b0;
      fatal_report_r      <= 1'b0;
      ur_report_r         <= 1'b0;
      ro_enable_r         <= 1'b1;
      mps_r               <= MPS_RESET;
      ext_tag_r           <= 1'b0;
      ns_enable_r         <= 1'b1;
      mrrs_r              <= MRRS_RESET;
      cor_detected_r      <= 1'b0;
      nonfatal_detected_r <= 1'b0;
      fatal_detected_r    <= 1'b0;
      ur_detected_r       <= 1'b0;
      bus_device_r        <= '0;
    end else begin
      mem_enable_r        <= mem_enable_nxt;
      master_enable_r     <= master_enable_nxt;
      parity_response_r   <= parity_response_nxt;
      serr_enable_r       <= serr_enable_nxt;
      intx_disable_r      <= intx_disable_nxt;
      target_abort_r      <= target_abort_nxt;
      system_error_r      <= system_error_nxt;
      bar0_r              <= bar0_nxt;
      bar2_r              <= bar2_nxt;
      bar4_r              <= bar4_nxt;
      interrupt_line_r    <= interrupt_line_nxt;
      power_state_r       <= power_state_nxt;
      msix_enable_r       <= msix_enable_nxt;
      msix_mask_r         <= msix_mask_nxt;
      cor_report_r        <= cor_report_nxt;
      nonfatal_report_r   <= nonfatal_report_nxt;
      fatal_report_r      <= fatal_report_nxt;
      ur_report_r         <= ur_report_nxt;
      ro_enable_r         <= ro_enable_nxt;
      mps_r               <= mps_nxt;
      ext_tag_r           <= ext_tag_nxt;
      ns_enable_r         <= ns_enable_nxt;
      mrrs_r              <= mrrs_nxt;
      cor_detected_r      <= cor_detected_nxt;
      nonfatal_detected_r <= nonfatal_detected_nxt;
      fatal_detected_r    <= fatal_detected_nxt;
      ur_detected_r       <= ur_detected_nxt;
      bus_device_r        <= bus_device_nxt;
    end
  end

  // READS
  always_comb begin
    o_read_data = '0;
    case (i_read_dw)
      REG_ID:           o_read_data = {DEVICE_ID, VENDOR_ID};
      REG_COMMAND:      o_read_data = command_image;
      REG_CLASS:        o_read_data = CLASS_REVISION;
      REG_BAR0_LO:      o_read_data = bar0_lo_image;
      REG_BAR0_HI:      o_read_data = bar0_hi_image;
      REG_BAR2_LO:      o_read_data = bar2_lo_image;
      REG_BAR2_HI:      o_read_data = bar2_hi_image;
      REG_BAR4_LO:      o_read_data = bar4_lo_image;
      REG_BAR4_HI:      o_read_data = bar4_hi_image;
      REG_SUBSYSTEM:    o_read_data = {DEVICE_ID, VENDOR_ID};
      REG_CAP_POINTER:  o_read_data = CAP_POINTER;
      REG_INTERRUPT:    o_read_data = interrupt_image;
      REG_PM_CAP:       o_read_data = PM_CAP;
      REG_PM_CSR:       o_read_data = pm_csr_image;
      REG_MSIX_CAP:     o_read_data = msix_image;
      REG_MSIX_TABLE:   o_read_data = MSIX_TABLE;
      REG_MSIX_PBA:     o_read_data = MSIX_PBA;
      REG_PCIE_CAP:     o_read_data = PCIE_CAP;
      REG_DEV_CAP:      o_read_data = DEV_CAP;
      REG_DEV_CONTROL:  o_read_data = dev_control_image;
      REG_LINK_CAP:     o_read_data = LINK_CAP;
      REG_LINK_CONTROL: o_read_data = LINK_STATUS;
      default:          o_read_data = '0;
    endcase
  end

  // INITIATE FUNCTION LEVEL RESET
  // The bit is not stored, and reads 0
  assign o_init_flr_write = i_write && (i_write_dw == REG_DEV_CONTROL) && write_set[DEV_INIT_FLR];

  // ERROR MESSAGES
  assign o_raise_cor = i_err_cor && cor_report_r;
  assign o_raise_nonfatal = i_err_nonfatal && (nonfatal_report_r || serr_enable_r) &&
      (ur_report_r || !i_err_unsupported);
  assign o_raise_fatal = i_err_fatal && (fatal_report_r || serr_enable_r);

  // STATE FOR OTHER UNITS
  always_comb begin
    o_cfg_state               = '0;
    o_cfg_state.bar0_base     = bar0_r;
    o_cfg_state.bar2_base     = bar2_r;
    o_cfg_state.bar4_base     = bar4_r;
    o_cfg_state.mem_enable    = mem_enable_r;
    o_cfg_state.master_enable = master_enable_r;
    o_cfg_state.mps           = mps_r;
    o_cfg_state.mrrs          = mrrs_r;
    o_cfg_state.ext_tag       = ext_tag_r;
    o_cfg_state.ro_enable     = ro_enable_r;
    o_cfg_state.ns_enable     = ns_enable_r;
    o_cfg_state.id            = {bus_device_r, 3'b000};
    o_cfg_state.msix_enable   = msix_enable_r;
    o_cfg_state.msix_mask     = msix_mask_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_power_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) power_state_r inside {PM_D0, PM_D3HOT});

  a_bar2_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bar2_r & ~BAR2_MASK) == '0);

  a_bar4_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bar4_r & ~BAR4_MASK) == '0);

  a_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> !(i_err_nonfatal || i_err_fatal));

  // A correctable error from the tag tracker can come with any local error
  a_error_class_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_err_nonfatal, i_err_fatal}));

  a_unsupported_is_nonfatal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_err_unsupported || i_err_abort) |-> i_err_nonfatal);
`endif

endmodule
