// General and containment blocks of BAR0, with error log, counters and classes.
module tnb_cfg_regs
  import tnb_pkg::*;
#(
    parameter logic SIDE         = SIDE_A,
    parameter int   SEG_SHIFT_W0 = 20,
    parameter int   SEG_SHIFT_W1 = 36
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_error,
    input  cause_e                      i_error_cause,
    input  tlp_hdr_t                    i_error_hdr,
    input  logic                        i_unexp_valid,       // from the tag tracker
    input  tlp_hdr_t                    i_unexp_hdr,
    input  logic     [             1:0] i_write_enable,      // per DW of the access
    input  logic     [   BAR0_DW_W-1:0] i_write_dw,
    input  logic     [            63:0] i_write_data,
    input  logic     [   BAR0_DW_W-1:0] i_read_dw,
    output logic     [            63:0] o_read_data,
    output logic                        o_err_cor,
    output logic                        o_err_nonfatal,
    output logic                        o_err_fatal,
    output logic                        o_err_unsupported,
    output logic                        o_err_abort,
    output logic     [TIMEOUT_US_W-1:0] o_timeout_us,
    output logic                        o_all_ones,
    output logic     [  STALL_US_W-1:0] o_stall_timeout_us,
    output logic                        o_arm,
    output logic                        o_cause_clear,
    output logic                        o_dropped_clear,
    input  logic     [            31:0] i_cont_status,
    input  logic     [            31:0] i_cont_cause,
    input  tlp_hdr_t                    i_cont_hdr,
    input  logic     [            31:0] i_cont_dropped
);

  // REGISTER OFFSETS
  localparam logic [BAR0_DW_W-1:0] GEN_ID = BAR0_GENERAL_DW + 12'h000;
  localparam logic [BAR0_DW_W-1:0] GEN_WINDOWS = BAR0_GENERAL_DW + 12'h001;
  localparam logic [BAR0_DW_W-1:0] GEN_SIDE = BAR0_GENERAL_DW + 12'h002;
  localparam logic [BAR0_DW_W-1:0] GEN_ERR_CAUSE = BAR0_GENERAL_DW + 12'h008;
  localparam logic [BAR0_DW_W-1:0] GEN_ERR_HDR = BAR0_GENERAL_DW + 12'h009;
  localparam logic [BAR0_DW_W-1:0] GEN_COUNTER = BAR0_GENERAL_DW + 12'h010;
  localparam logic [BAR0_DW_W-1:0] CONT_STATUS = BAR0_CONT_DW + 12'h000;
  localparam logic [BAR0_DW_W-1:0] CONT_CTRL = BAR0_CONT_DW + 12'h001;
  localparam logic [BAR0_DW_W-1:0] CONT_CAUSE = BAR0_CONT_DW + 12'h002;
  localparam logic [BAR0_DW_W-1:0] CONT_HDR = BAR0_CONT_DW + 12'h004;
  localparam logic [BAR0_DW_W-1:0] CONT_DROPPED = BAR0_CONT_DW + 12'h008;
  localparam logic [BAR0_DW_W-1:0] CONT_TIMEOUT = BAR0_CONT_DW + 12'h010;
  localparam logic [BAR0_DW_W-1:0] CONT_STALL = BAR0_CONT_DW + 12'h011;

  // REGISTER CONTENT
  localparam logic [31:0] BLOCK_ID = 32'h544E_4201;
  localparam int ERR_VALID = 31;
  localparam int SHIFT_W = 6;
  localparam int WINDOW1_LSB = 8;
  localparam int ACCESS_DW = 2;
  localparam int ALL_ONES_BIT = 8;
  localparam int ARM_BIT = 0;
  localparam int CAUSE_CLEAR_BIT = 31;
  localparam logic [TIMEOUT_US_W-1:0] TIMEOUT_MIN = TIMEOUT_US_W'(1);
  localparam logic [TIMEOUT_US_W-1:0] TIMEOUT_MAX = TIMEOUT_US_W'(TIMEOUT_US_MAX);

  // COUNTERS
  localparam int COUNTERS = 4;
  localparam int COUNTER_W = 32;
  localparam int CNT_MALFORMED = 0;
  localparam int CNT_REFUSED = 1;
  localparam int CNT_SEG_DROP = 2;
  localparam int CNT_UNEXP_CPL = 3;

  // ERROR CLASSES
  logic is_fatal;
  logic is_nonfatal;
  logic is_cor;

  always_comb begin
    is_fatal    = 1'b0;
    is_nonfatal = 1'b0;
    is_cor      = 1'b0;
    case (i_error_cause)
      CAUSE_MALFORMED: is_fatal = 1'b1;
      CAUSE_UNSUPPORTED, CAUSE_NO_BAR, CAUSE_MEM_DISABLED, CAUSE_RID_MISS, CAUSE_INVALID_SEG,
      CAUSE_BAR0_LENGTH, CAUSE_POISONED, CAUSE_MASTER_OFF, CAUSE_BAD_FUNCTION, CAUSE_WINDOW_READ:
      is_nonfatal = 1'b1;
      CAUSE_UNEXPECTED_CPL: is_cor = 1'b1;
      CAUSE_NONE: begin
      end
      default: begin
      end
    endcase
  end

  assign o_err_fatal       = i_error && is_fatal;
  assign o_err_nonfatal    = i_error && is_nonfatal;
  assign o_err_cor         = (i_error && is_cor) || i_unexp_valid;
  assign o_err_unsupported = i_error && is_nonfatal && (i_error_cause != CAUSE_BAR0_LENGTH);
  assign o_err_abort       = i_error && (i_error_cause == CAUSE_BAR0_LENGTH);

  // WRITE DECODE
  logic [BAR0_DW_W-1:0] write_dw      [ACCESS_DW];
  logic [         31:0] write_word    [ACCESS_DW];
  logic                 clear_log;
  logic [ COUNTERS-1:0] clear_counter;
  logic                 control_write;
  logic [         31:0] control_word;
  logic                 timeout_write;
  logic [         31:0] timeout_word;
  logic                 stall_write;
  logic [         31:0] stall_word;
  logic                 cause_clear;
  logic                 dropped_clear;

  assign write_dw[0]   = i_write_dw;
  assign write_dw[1]   = i_write_dw + 1'b1;
  assign write_word[0] = i_write_data[31:0];
  assign write_word[1] = i_write_data[63:32];

  always_comb begin
    clear_log     = 1'b0;
    clear_counter = '0;
    control_write = 1'b0;
    control_word  = '0;
    timeout_write = 1'b0;
    timeout_word  = '0;
    stall_write   = 1'b0;
    stall_word    = '0;
    cause_clear   = 1'b0;
    dropped_clear = 1'b0;
    for (int d = 0; d < ACCESS_DW; d++) begin
      if (i_write_enable[d]) begin
        if (write_dw[d] == GEN_ERR_CAUSE && write_word[d][ERR_VALID]) begin
          clear_log = 1'b1;
        end
        for (int c = 0; c < COUNTERS; c++) begin
          if (write_dw[d] == GEN_COUNTER + c[BAR0_DW_W-1:0]) begin
            clear_counter[c] = 1'b1;
          end
        end
        if (write_dw[d] == CONT_CTRL) begin
          control_write = 1'b1;
          control_word  = write_word[d];
        end
        if (write_dw[d] == CONT_TIMEOUT) begin
          timeout_write = 1'b1;
          timeout_word  = write_word[d];
        end
        if (write_dw[d] == CONT_STALL) begin
          stall_write = 1'b1;
          stall_word  = write_word[d];
        end
        if (write_dw[d] == CONT_CAUSE && write_word[d][CAUSE_CLEAR_BIT]) begin
          cause_clear = 1'b1;
        end
        if (write_dw[d] == CONT_DROPPED) begin
          dropped_clear = 1'b1;
        end
      end
    end
  end

  // ERROR LOG
  // The log takes the local error before the tag tracker's. A clear and an error in one cycle leave
  // the error logged, because the clear comes first.
  logic     log_valid_r;
  logic     log_valid_nxt;
  cause_e   log_cause_r;
  cause_e   log_cause_nxt;
  tlp_hdr_t log_hdr_r;
  tlp_hdr_t log_hdr_nxt;
  logic     log_open;

  assign log_open = !log_valid_r || clear_log;

  always_comb begin
    log_valid_nxt = log_valid_r;
    log_cause_nxt = log_cause_r;
    log_hdr_nxt   = log_hdr_r;

    if (clear_log) begin
      log_valid_nxt = 1'b0;
      log_cause_nxt = CAUSE_NONE;
      log_hdr_nxt   = '0;
    end

    if (i_error && log_open) begin
      log_valid_nxt = 1'b1;
      log_cause_nxt = i_error_cause;
      log_hdr_nxt   = i_error_hdr;
    end else if (i_unexp_valid && log_open) begin
      log_valid_nxt = 1'b1;
      log_cause_nxt = CAUSE_UNEXPECTED_CPL;
      log_hdr_nxt   = i_unexp_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_cause_r <= CAUSE_NONE;
      log_hdr_r   <= '0;
    end else begin
      log_valid_r <= log_valid_nxt;
      log_cause_r <= log_cause_nxt;
      log_hdr_r   <= log_hdr_nxt;
    end
  end

  // ERROR COUNTERS
  // A local error and an unexpected completion can both count in CNT_UNEXP_CPL in one cycle. An
  // event in the cycle of a clear is counted after the clear.
  localparam int STEP_W = 2;

  logic [   STEP_W-1:0] count_step  [COUNTERS];
  logic [COUNTER_W-1:0] counter_r   [COUNTERS];
  logic [COUNTER_W-1:0] counter_nxt [COUNTERS];
  logic [  COUNTER_W:0] counter_sum [COUNTERS];

  // Only a posted write dropped for an invalid segment counts in CNT_SEG_DROP
  logic seg_write_drop;

  assign seg_write_drop = (i_error_cause == CAUSE_INVALID_SEG) && fmt_has_data(
      i_error_hdr[0][31:29]
  );

  always_comb begin
    count_step[CNT_MALFORMED] = STEP_W'(o_err_fatal);
    count_step[CNT_REFUSED]   = STEP_W'(o_err_nonfatal && !seg_write_drop);
    count_step[CNT_SEG_DROP]  = STEP_W'(o_err_nonfatal && seg_write_drop);
    count_step[CNT_UNEXP_CPL] = STEP_W'(i_error && is_cor) + STEP_W'(i_unexp_valid);
  end

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      counter_sum[c] = {1'b0, counter_r[c]} + (COUNTER_W + 1)'(count_step[c]);
      if (clear_counter[c]) begin
        counter_nxt[c] = COUNTER_W'(count_step[c]);
      end else if (counter_sum[c][COUNTER_W]) begin
        counter_nxt[c] = '1;
      end else begin
        counter_nxt[c] = counter_sum[c][COUNTER_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COUNTERS; c++) begin
      if (!i_rst_n) begin
        counter_r[c] <= '0;
      end else begin
        counter_r[c] <= counter_nxt[c];
      end
    end
  end

  // CONTAINMENT CONTROLS
  // ARM, the record clear and the drop counter clear are pulses to the containment unit
  logic [TIMEOUT_US_W-1:0] timeout_r;
  logic [TIMEOUT_US_W-1:0] timeout_nxt;
  logic [TIMEOUT_US_W-1:0] timeout_value;
  logic                    all_ones_r;
  logic                    all_ones_nxt;
  logic [  STALL_US_W-1:0] stall_r;
  logic [  STALL_US_W-1:0] stall_nxt;
  logic                    arm_r;
  logic                    cause_clear_r;
  logic                    dropped_clear_r;
  logic                    unused_control_bits;

  assign timeout_value = timeout_word[TIMEOUT_US_W-1:0];
  assign unused_control_bits = ^{control_word[31:ALL_ONES_BIT+1],
                                 control_word[ALL_ONES_BIT-1:ARM_BIT+1],
                                 timeout_word[31:TIMEOUT_US_W], stall_word[31:STALL_US_W]};

  always_comb begin
    timeout_nxt  = timeout_r;
    all_ones_nxt = all_ones_r;
    stall_nxt    = stall_write ? stall_word[STALL_US_W-1:0] : stall_r;
    if (timeout_write) begin
      if (timeout_value < TIMEOUT_MIN) begin
        timeout_nxt = TIMEOUT_MIN;
      end else if (timeout_value > TIMEOUT_MAX) begin
        timeout_nxt = TIMEOUT_MAX;
      end else begin
        timeout_nxt = timeout_value;
      end
    end
    if (control_write) begin
      all_ones_nxt = control_word[ALL_ONES_BIT];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r       <= TIMEOUT_MAX;
      all_ones_r      <= 1'b0;
      stall_r         <= '0;
      arm_r           <= 1'b0;
      cause_clear_r   <= 1'b0;
      dropped_clear_r <= 1'b0;
    end else begin
      timeout_r       <= timeout_nxt;
      all_ones_r      <= all_ones_nxt;
      stall_r         <= stall_nxt;
      arm_r           <= control_write && control_word[ARM_BIT];
      cause_clear_r   <= cause_clear;
      dropped_clear_r <= dropped_clear;
    end
  end

  assign o_timeout_us       = timeout_r;
  assign o_all_ones         = all_ones_r;
  assign o_stall_timeout_us = stall_r;
  assign o_arm              = arm_r;
  assign o_cause_clear      = cause_clear_r;
  assign o_dropped_clear    = dropped_clear_r;

  // READS
  logic [BAR0_DW_W-1:0] read_dw  [ACCESS_DW];
  logic [         31:0] read_word[ACCESS_DW];

  assign read_dw[0] = i_read_dw;
  assign read_dw[1] = i_read_dw + 1'b1;

  always_comb begin
    for (int d = 0; d < ACCESS_DW; d++) begin
      read_word[d] = '0;
      case (read_dw[d])
        GEN_ID:       read_word[d] = BLOCK_ID;
        GEN_WINDOWS: begin
          read_word[d][0+:SHIFT_W]           = SHIFT_W'(SEG_SHIFT_W0);
          read_word[d][WINDOW1_LSB+:SHIFT_W] = SHIFT_W'(SEG_SHIFT_W1);
        end
        GEN_SIDE:     read_word[d][0] = SIDE;
        GEN_ERR_CAUSE: begin
          read_word[d][ERR_VALID] = log_valid_r;
          read_word[d][3:0]       = log_cause_r;
        end
        CONT_STATUS:  read_word[d] = i_cont_status;
        CONT_CTRL:    read_word[d][ALL_ONES_BIT] = all_ones_r;
        CONT_CAUSE:   read_word[d] = i_cont_cause;
        CONT_DROPPED: read_word[d] = i_cont_dropped;
        CONT_TIMEOUT: read_word[d][TIMEOUT_US_W-1:0] = timeout_r;
        CONT_STALL:   read_word[d][STALL_US_W-1:0] = stall_r;
        default: begin
        end
      endcase
      for (int h = 0; h < HDR_DW; h++) begin
        if (read_dw[d] == GEN_ERR_HDR + h[BAR0_DW_W-1:0]) begin
          read_word[d] = log_hdr_r[h];
        end
      end
      for (int c = 0; c < COUNTERS; c++) begin
        if (read_dw[d] == GEN_COUNTER + c[BAR0_DW_W-1:0]) begin
          read_word[d] = counter_r[c];
        end
      end
      for (int h = 0; h < HDR_DW; h++) begin
        if (read_dw[d] == CONT_HDR + h[BAR0_DW_W-1:0]) begin
          read_word[d] = i_cont_hdr[h];
        end
      end
    end
  end

  assign o_read_data = {read_word[1], read_word[0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_error_cause_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_error |-> (is_fatal || is_nonfatal || is_cor));

  a_write_or_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_error && (i_write_enable != '0)));

  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_valid_r && !clear_log |=> log_valid_r && $stable(
      log_cause_r
  ) && $stable(
      log_hdr_r
  ));

  a_unexp_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unexp_valid && !i_error && log_open |=> log_valid_r && log_cause_r == CAUSE_UNEXPECTED_CPL);

  a_timeout_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timeout_r >= TIMEOUT_MIN && timeout_r <= TIMEOUT_MAX);

  a_arm_pulse_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm |-> $past(
      control_write && control_word[ARM_BIT]
  ));

  a_clear_pulses_from_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cause_clear |-> $past(
      cause_clear
  )) and(o_dropped_clear |-> $past(
      dropped_clear
  )));

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    a_counter_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        counter_r[c] == '1 && !clear_counter[c] |=> counter_r[c] == '1);
  end
`endif

endmodule
