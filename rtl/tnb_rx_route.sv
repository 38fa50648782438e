// Decode, table lookup and route of the receive pipeline, S1 to S3.
module tnb_rx_route
  import tnb_pkg::*;
#(
    parameter int SEG_SHIFT_W0 = 20,
    parameter int SEG_SHIFT_W1 = 36,
    parameter int PLD_DW_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,  // function reset, every TLP in the pipeline is discarded
    input logic i_epoch,
    input cfg_state_t i_cfg_state,
    input logic i_far_master_enable,
    input logic i_valid,  // S1
    input logic i_blocked,
    input tlp_hdr_t i_hdr,
    input logic [PLD_DW_W-1:0] i_data,
    input logic i_has_pld,
    input logic i_length_error,
    input logic i_cfg_write,
    output logic o_lookup_valid,
    output logic o_lookup_window,
    output logic [SEG_IDX_W-1:0] o_lookup_index,
    output logic [15:0] o_lookup_rid,
    output logic o_table_valid,
    output logic o_table_write,
    output logic [BAR0_DW_W-1:0] o_table_dw,
    output logic [1:0] o_table_dw_en,
    output logic [63:0] o_table_data,
    input logic i_seg_valid,
    input logic [SEG_BASE_W-1:0] i_seg_base,
    input logic i_rid_ok,
    input logic [63:0] i_table_rdata,
    output logic o_s2_valid,
    output logic o_s2_blocked,
    output logic o_s2_cfg_write,
    output logic o_s2_traffic,  // window or peer TLP
    output tlp_hdr_t o_s2_hdr,
    output logic o_valid,  // S3
    output logic o_blocked,
    output logic o_traffic,
    output tlp_hdr_t o_hdr,
    output logic [63:0] o_data,  // payload DWs, or the BAR0 table read
    output logic o_has_pld,
    output logic o_cfg_write,
    output logic o_malformed,
    output logic o_np_type,
    output logic o_posted_write,
    output logic o_bar0,
    output logic o_peer,
    output logic o_completion_type,
    output logic o_forward,
    output logic o_forward_write,
    output logic o_forward_read,
    output logic o_marker,
    output logic o_counted,  // write routed to the P queue
    output logic o_numbered,  // counted write that takes an arrival number
    output logic o_completion,
    output loc_op_e o_op,
    output cause_e o_cause,
    output logic o_non_posted,
    output logic o_abort,
    output logic [1:0] o_dw_valid,
    output logic [BAR0_SHIFT-1:2] o_offset,  // BAR0 offset of a peer write
    output logic [63:2] o_translated,
    output logic [COST_W-1:0] o_cost_small,  // answer beats at MPS 128
    output logic [COST_W-1:0] o_cost_large,  // answer beats at MPS 256
    output logic [ARRIVAL_W-1:0] o_stamp
);

  localparam logic [63:0] WIN0_LOW = ~({64{1'b1}} << SEG_SHIFT_W0);  // offset in a segment
  localparam logic [63:0] WIN1_LOW = ~({64{1'b1}} << SEG_SHIFT_W1);

  function automatic logic [63:2] hdr_address(input logic is_4dw, input logic [31:0] dw2,
                                              input logic [31:2] dw3);
    if (is_4dw) begin
      return {dw2, dw3};
    end
    return {32'h0, dw2[31:2]};
  endfunction

  // STAGE REGISTERS
  logic s2_valid_r;
  tlp_hdr_t s2_hdr_r;
  logic [PLD_DW_W-1:0] s2_data_r;
  logic s2_has_pld_r;
  logic s2_cfg_write_r;
  logic s2_blocked_r;
  logic s2_peer_r;
  logic s2_malformed_r;
  logic s2_np_type_r;
  logic s2_posted_write_r;
  logic s2_bar0_r;
  logic s2_window_r;
  logic s2_completion_r;
  logic s2_window_sel_r;
  logic [SEG_IDX_W-1:0] s2_seg_index_r;
  loc_op_e s2_op_r;
  cause_e s2_cause_r;
  logic s2_non_posted_r;
  logic s2_abort_r;
  logic [1:0] s2_dw_valid_r;
  logic [1:0] s2_table_dw_en_r;

  logic s3_valid_r;
  tlp_hdr_t s3_hdr_r;
  logic [PLD_DW_W-1:0] s3_data_r;
  logic s3_has_pld_r;
  logic s3_cfg_write_r;
  logic s3_blocked_r;
  logic s3_peer_r;
  logic s3_malformed_r;
  logic s3_np_type_r;
  logic s3_posted_write_r;
  logic s3_bar0_r;
  logic s3_window_r;
  logic s3_completion_r;
  logic s3_window_sel_r;
  loc_op_e s3_op_r;
  cause_e s3_cause_r;
  logic s3_non_posted_r;
  logic s3_abort_r;
  logic [1:0] s3_dw_valid_r;

  logic [ARRIVAL_W-1:0] p_count_r;  // writes routed to the P queue, wrapping
  logic [ARRIVAL_W-1:0] p_count_nxt;

  // S1 DECODE
  tlp_dw0_t s1_dw0;
  logic [63:0] s1_address;
  logic d_malformed;
  logic d_np_type;
  logic d_posted_write;
  logic d_bar0;
  logic d_peer;
  logic d_window;
  logic d_completion;
  logic d_window_sel;
  logic [SEG_IDX_W-1:0] d_seg_index;
  loc_op_e d_op;
  cause_e d_cause;
  logic d_non_posted;
  logic d_abort;
  logic [1:0] d_dw_valid;
  logic [1:0] d_table_dw_en;

  assign s1_dw0 = i_hdr[0];
  assign s1_address = {hdr_address(fmt_is_4dw(s1_dw0.fmt), i_hdr[2], i_hdr[3][31:2]), 2'b00};

  tnb_rx_decode #(
      .SEG_SHIFT_W0(SEG_SHIFT_W0),
      .SEG_SHIFT_W1(SEG_SHIFT_W1)
  ) u_decode (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_hdr         (i_hdr),
      .i_address     (s1_address),
      .i_length_error(i_length_error),
      .i_cfg_state   (i_cfg_state),
      .o_malformed   (d_malformed),
      .o_np_type     (d_np_type),
      .o_posted_write(d_posted_write),
      .o_bar0        (d_bar0),
      .o_peer        (d_peer),
      .o_window      (d_window),
      .o_completion  (d_completion),
      .o_window_sel  (d_window_sel),
      .o_seg_index   (d_seg_index),
      .o_op          (d_op),
      .o_cause       (d_cause),
      .o_non_posted  (d_non_posted),
      .o_abort       (d_abort),
      .o_dw_valid    (d_dw_valid),
      .o_table_dw_en (d_table_dw_en)
  );

  // S2 LOOKUP
  tlp_dw0_t s2_dw0;
  tlp_req_dw1_t s2_dw1;
  logic [31:0] s2_address_dw;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r   <= 1'b0;
      s2_blocked_r <= 1'b0;
    end else begin
      s2_valid_r   <= i_valid && !i_flush;
      s2_blocked_r <= i_blocked || i_epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s2_hdr_r <= i_hdr;
      s2_data_r <= i_data;
      s2_has_pld_r <= i_has_pld;
      s2_cfg_write_r <= i_cfg_write;
      s2_malformed_r <= d_malformed;
      s2_np_type_r <= d_np_type;
      s2_posted_write_r <= d_posted_write;
      s2_bar0_r <= d_bar0;
      s2_peer_r <= d_peer;
      s2_window_r <= d_window;
      s2_completion_r <= d_completion;
      s2_window_sel_r <= d_window_sel;
      s2_seg_index_r <= d_seg_index;
      s2_op_r <= d_op;
      s2_cause_r <= d_cause;
      s2_non_posted_r <= d_non_posted;
      s2_abort_r <= d_abort;
      s2_dw_valid_r <= d_dw_valid;
      s2_table_dw_en_r <= d_table_dw_en;
    end
  end

  assign s2_dw0 = s2_hdr_r[0];
  assign s2_dw1 = s2_hdr_r[1];
  assign s2_address_dw = fmt_is_4dw(s2_dw0.fmt) ? s2_hdr_r[3] : s2_hdr_r[2];

  assign o_lookup_valid = s2_valid_r && s2_window_r && !i_flush;
  assign o_lookup_window = s2_window_sel_r;
  assign o_lookup_index = s2_seg_index_r;
  assign o_lookup_rid = s2_dw1.requester_id;

  assign o_table_valid = s2_valid_r && s2_bar0_r && !i_flush;
  assign o_table_write = s2_posted_write_r;
  assign o_table_dw = s2_address_dw[BAR0_SHIFT-1:2];
  assign o_table_dw_en = s2_table_dw_en_r;
  assign o_table_data = s2_data_r;

  // S3 ROUTE
  tlp_dw0_t s3_dw0;
  logic s3_window_ok;
  logic s3_forward;
  logic s3_forward_write;
  logic s3_forward_read;
  logic s3_marker;
  logic s3_counted;
  logic s3_numbered;
  logic s3_completion;
  loc_op_e s3_op;
  cause_e s3_cause;
  logic [63:2] s3_address;
  logic [63:2] s3_base;
  logic [63:2] s3_low_mask;
  logic [63:2] s3_translated;
  logic [63:0] s3_local_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      s3_blocked_r <= 1'b0;
    end else begin
      s3_valid_r   <= s2_valid_r && !i_flush;
      s3_blocked_r <= s2_blocked_r || i_epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_hdr_r <= s2_hdr_r;
      s3_data_r <= s2_data_r;
      s3_has_pld_r <= s2_has_pld_r;
      s3_cfg_write_r <= s2_cfg_write_r;
      s3_malformed_r <= s2_malformed_r;
      s3_np_type_r <= s2_np_type_r;
      s3_posted_write_r <= s2_posted_write_r;
      s3_bar0_r <= s2_bar0_r;
      s3_peer_r <= s2_peer_r;
      s3_window_r <= s2_window_r;
      s3_completion_r <= s2_completion_r;
      s3_window_sel_r <= s2_window_sel_r;
      s3_op_r <= s2_op_r;
      s3_cause_r <= s2_cause_r;
      s3_non_posted_r <= s2_non_posted_r;
      s3_abort_r <= s2_abort_r;
      s3_dw_valid_r <= s2_dw_valid_r;
    end
  end

  assign s3_dw0 = s3_hdr_r[0];
  // Containment comes before the window checks, so a blocked request is dropped or
  // answered even while the far side's function reset has cleared its Bus Master Enable
  assign s3_window_ok = i_seg_valid && i_rid_ok && i_far_master_enable;
  assign s3_forward = s3_valid_r && s3_window_r && (s3_window_ok || s3_blocked_r || i_epoch);
  assign s3_forward_write = s3_forward && s3_posted_write_r && !i_flush;
  assign s3_forward_read = s3_forward && !s3_posted_write_r;
  assign s3_marker = s3_valid_r && s3_peer_r && !i_flush;
  assign s3_counted = s3_forward_write || s3_marker;
  assign s3_numbered = s3_counted && !s3_blocked_r && !i_epoch;
  assign s3_completion = s3_valid_r && s3_completion_r && !i_flush;

  always_comb begin
    s3_op = s3_op_r;
    s3_cause = s3_cause_r;
    if (s3_window_r && !s3_window_ok && !s3_blocked_r && !i_epoch) begin
      s3_op = LOC_REFUSE;
      if (!i_seg_valid) begin
        s3_cause = CAUSE_INVALID_SEG;
      end else if (!i_rid_ok) begin
        s3_cause = CAUSE_RID_MISS;
      end else begin
        s3_cause = CAUSE_MASTER_OFF;
      end
    end
  end

  // Translation replaces the address bits at and above the segment shift, with no adder
  assign s3_address = hdr_address(fmt_is_4dw(s3_dw0.fmt), s3_hdr_r[2], s3_hdr_r[3][31:2]);
  assign s3_base = {i_seg_base, (SEG_SHIFT_MIN - 2)'(0)};
  assign s3_low_mask = s3_window_sel_r ? WIN1_LOW[63:2] : WIN0_LOW[63:2];
  assign s3_translated = (s3_base & ~s3_low_mask) | (s3_address & s3_low_mask);

  // A read's all-ones answer takes ceil(B / MPS) + ceil(B / 64) beats. With n = Length - 1,
  // where Length 0 wraps to 1023, ceil(Length / 2^k) is (n >> k) + 1.
  logic [       5:0] s3_blocks;  // (Length - 1) / 16
  logic [COST_W-1:0] s3_cost_small;
  logic [COST_W-1:0] s3_cost_large;

  assign s3_blocks = 6'((s3_dw0.length - 1'b1) >> 4);
  assign s3_cost_small = COST_W'(s3_blocks) + COST_W'(s3_blocks[5:1]) + COST_W'(2);
  assign s3_cost_large = COST_W'(s3_blocks) + COST_W'(s3_blocks[5:2]) + COST_W'(2);

  always_comb begin
    s3_local_data = s3_data_r;
    if (s3_bar0_r && !s3_posted_write_r) begin
      s3_local_data = i_table_rdata;
    end else if (s3_dw0.length == LENGTH_W'(1)) begin
      s3_local_data[63:32] = '0;
    end
  end

  // ORDERING STAMPS
  // Every write numbered here ends in exactly one push or one drop at S4, in this order,
  // which is how ord numbers them. Reads and completions take the count of writes that
  // passed S3 before them. A write already blocked here is dropped at S4 whatever comes,
  // and nothing waits for it, so it takes no number. While the bridge is contained the
  // writes dropped at ingress then never hold the numbering behind a write that waits on TX.
  assign p_count_nxt = p_count_r + ARRIVAL_W'(s3_numbered);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_count_r <= '0;
    end else begin
      p_count_r <= p_count_nxt;
    end
  end

  // OUTPUTS
  assign o_s2_valid = s2_valid_r;
  assign o_s2_blocked = s2_blocked_r;
  assign o_s2_cfg_write = s2_cfg_write_r;
  assign o_s2_traffic = s2_window_r || s2_peer_r;
  assign o_s2_hdr = s2_hdr_r;

  assign o_valid = s3_valid_r;
  assign o_blocked = s3_blocked_r;
  assign o_traffic = s3_window_r || s3_peer_r;
  assign o_hdr = s3_hdr_r;
  assign o_data = s3_local_data;
  assign o_has_pld = s3_has_pld_r;
  assign o_cfg_write = s3_cfg_write_r;
  assign o_malformed = s3_malformed_r;
  assign o_np_type = s3_np_type_r;
  assign o_posted_write = s3_posted_write_r;
  assign o_bar0 = s3_bar0_r;
  assign o_peer = s3_peer_r;
  assign o_completion_type = s3_completion_r;
  assign o_forward = s3_forward;
  assign o_forward_write = s3_forward_write;
  assign o_forward_read = s3_forward_read;
  assign o_marker = s3_marker;
  assign o_counted = s3_counted;
  assign o_numbered = s3_numbered;
  assign o_completion = s3_completion;
  assign o_op = s3_op;
  assign o_cause = s3_cause;
  assign o_non_posted = s3_non_posted_r;
  assign o_abort = s3_abort_r;
  assign o_dw_valid = s3_dw_valid_r;
  assign o_offset = s3_address[BAR0_SHIFT-1:2];
  assign o_translated = s3_translated;
  assign o_cost_small = s3_cost_small;
  assign o_cost_large = s3_cost_large;
  assign o_stamp = p_count_r;

  // UNUSED BITS
  logic unused_bits;

  assign unused_bits = ^{s1_dw0, s2_dw0, s2_dw1, s2_address_dw, s3_dw0};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_xlat_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lookup_valid && o_table_valid));
`endif

endmodule
