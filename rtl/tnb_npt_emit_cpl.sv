// Completion stage of the emission, turning one planned completion into its header and payload command.
module tnb_npt_emit_cpl
  import tnb_pkg::*;
  import tnb_npt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_plan_move,
    input  read_t                   i_read,
    input  logic       [ADDR_W-1:0] i_plan_addr,   // first byte of the completion
    input  logic                    i_plan_first,
    input  logic                    i_plan_last,
    input  logic                    i_event_near,
    input  logic                    i_hdr_full,
    input  logic                    i_cmd_full,
    output logic                    o_take,        // a planned completion can move in
    output logic                    o_push,
    output logic                    o_valid,
    output hdr_entry_t              o_hdr,
    output seq_cmd_t                o_cmd
);

  // COMPLETION ARITHMETIC
  // Every completion but the first starts on an MPS boundary, so its Lower Address is
  // zero and its lanes need no rotation.
  logic                            cpl_valid_r;
  read_t                           cpl_read_r;
  logic         [      ADDR_W-1:0] cpl_addr_r;
  logic                            cpl_first_r;
  logic                            cpl_last_r;
  logic                            cpl_push;

  logic         [             5:0] cpl_lo_dw;  // first and last DW inside the MPS block
  logic         [             5:0] cpl_hi_dw;
  logic         [             6:0] cpl_length;
  logic         [             1:0] cpl_lo_line;
  logic         [             1:0] cpl_hi_line;
  logic         [SLOT_COUNT_W-1:0] cpl_lines;
  logic         [SLOT_COUNT_W-1:0] cpl_beats;
  logic         [      LANE_W-1:0] cpl_shift;
  logic         [      ADDR_W-1:0] cpl_byte_count;
  logic         [     BEAT_DW-1:0] cpl_last_dw;
  tlp_dw0_t                        cpl_dw0;
  tlp_cpl_dw1_t                    cpl_dw1;
  tlp_cpl_dw2_t                    cpl_dw2;
  hdr_entry_t                      hdr_in;
  seq_cmd_t                        cmd_in;

  assign cpl_push = cpl_valid_r && !i_hdr_full && !i_cmd_full;
  assign o_take   = !cpl_valid_r || cpl_push;
  assign o_push   = cpl_push;
  assign o_valid  = cpl_valid_r;
  assign o_hdr    = hdr_in;
  assign o_cmd    = cmd_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_valid_r <= 1'b0;
    end else if (i_event_near) begin
      cpl_valid_r <= 1'b0;
    end else if (o_take) begin
      cpl_valid_r <= i_plan_move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_plan_move) begin
      cpl_read_r  <= i_read;
      cpl_addr_r  <= i_plan_addr;
      cpl_first_r <= i_plan_first;
      cpl_last_r  <= i_plan_last;
    end
  end

  always_comb begin
    if (cpl_read_r.mps256) begin
      cpl_lo_dw   = cpl_first_r ? cpl_addr_r[7:2] : 6'd0;
      cpl_hi_dw   = cpl_last_r ? cpl_read_r.last_addr[7:2] : 6'd63;
      cpl_lo_line = cpl_first_r ? cpl_addr_r[7:6] : 2'd0;
      cpl_hi_line = cpl_last_r ? cpl_read_r.last_addr[7:6] : 2'd3;
    end else begin
      cpl_lo_dw   = cpl_first_r ? {1'b0, cpl_addr_r[6:2]} : 6'd0;
      cpl_hi_dw   = cpl_last_r ? {1'b0, cpl_read_r.last_addr[6:2]} : 6'd31;
      cpl_lo_line = cpl_first_r ? {1'b0, cpl_addr_r[6]} : 2'd0;
      cpl_hi_line = cpl_last_r ? {1'b0, cpl_read_r.last_addr[6]} : 2'd1;
    end

    cpl_length     = {1'b0, cpl_hi_dw} - {1'b0, cpl_lo_dw} + 7'd1;
    cpl_lines      = {1'b0, cpl_hi_line} - {1'b0, cpl_lo_line} + 3'd1;
    cpl_beats      = cpl_length[6:4] + SLOT_COUNT_W'(cpl_length[3:0] != '0);
    cpl_last_dw    = (cpl_length[3:0] == '0) ? '1 : ~({BEAT_DW{1'b1}} << cpl_length[3:0]);
    cpl_shift      = cpl_first_r ? cpl_addr_r[5:2] : '0;
    cpl_byte_count = cpl_read_r.end_addr - cpl_addr_r;
  end

  // HEADER
  always_comb begin
    cpl_dw0               = '0;
    cpl_dw0.fmt           = cpl_read_r.has_data ? FMT_3DW_DATA : FMT_3DW;
    cpl_dw0.kind          = TYPE_CPL;
    cpl_dw0.tag9          = cpl_read_r.tag[9];
    cpl_dw0.tc            = cpl_read_r.tc;
    cpl_dw0.tag8          = cpl_read_r.tag[8];
    cpl_dw0.ido           = cpl_read_r.ido;
    cpl_dw0.ep            = cpl_read_r.ep;
    cpl_dw0.ro            = cpl_read_r.ro;
    cpl_dw0.ns            = cpl_read_r.ns;
    cpl_dw0.length        = cpl_read_r.has_data ? LENGTH_W'(cpl_length) : '0;

    cpl_dw1               = '0;
    cpl_dw1.completer_id  = cpl_read_r.completer_id;
    cpl_dw1.status        = cpl_read_r.status;
    cpl_dw1.byte_count    = cpl_byte_count[11:0];  // 4096 is sent as 0

    cpl_dw2               = '0;
    cpl_dw2.requester_id  = cpl_read_r.requester_id;
    cpl_dw2.tag           = cpl_read_r.tag[7:0];
    cpl_dw2.lower_address = cpl_addr_r[6:0];

    hdr_in                = '0;
    hdr_in.hdr            = {cpl_dw2, cpl_dw1, cpl_dw0};
    hdr_in.beats          = cpl_read_r.has_data ? BEATS_W'(cpl_beats) : '0;
    hdr_in.last_dw        = cpl_read_r.has_data ? cpl_last_dw : '0;
    hdr_in.first          = cpl_first_r;
    hdr_in.answer_only    = cpl_read_r.answer_only;
    hdr_in.gen            = cpl_read_r.gen;
    hdr_in.slot           = cpl_read_r.slot;
    hdr_in.head_tag       = cpl_read_r.head_tag;

    cmd_in                = '0;
    cmd_in.buffer         = cpl_read_r.from_buffer;
    cmd_in.data           = cpl_read_r.has_data;
    cmd_in.count          = cpl_read_r.from_buffer ? cpl_lines : cpl_beats;
    cmd_in.flush          = (cpl_shift != '0) && (cpl_beats == cpl_lines) && (cpl_lines != 3'd1);
    cmd_in.start          = cpl_first_r;
    cmd_in.last           = cpl_last_r;
    cmd_in.head_tag       = cpl_read_r.head_tag;
    cmd_in.head_last_line = cpl_read_r.head_last_line;
    cmd_in.head_next      = cpl_read_r.head_next;
    cmd_in.line           = cpl_addr_r[8:6];
    cmd_in.shift          = cpl_shift;
    cmd_in.answer_only    = cpl_read_r.answer_only;
    cmd_in.gen            = cpl_read_r.gen;
    cmd_in.slot           = cpl_read_r.slot;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ADDR_W-1:0] next_byte_count_r;  // Byte Count the next completion of the answer must carry
  logic [ADDR_W-1:0] cpl_delivered;

  assign cpl_delivered = ADDR_W'({cpl_length, 2'b00}) - ADDR_W'(cpl_addr_r[1:0]);

  always_ff @(posedge i_clk) begin
    if (cpl_push) begin
      next_byte_count_r <= cpl_byte_count - cpl_delivered;
    end
  end

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_push && cpl_read_r.has_data |-> cpl_length != '0
    && cpl_length <= (cpl_read_r.mps256 ? 7'd64 : 7'd32));

  a_byte_count_covers_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_push && cpl_read_r.has_data |-> (cpl_last_r
    ? cpl_delivered >= cpl_byte_count && cpl_delivered - cpl_byte_count <= 13'd3
    : cpl_delivered < cpl_byte_count));

  a_byte_count_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_push && !cpl_first_r |-> cpl_byte_count == next_byte_count_r && cpl_addr_r[6:0] == '0);

  a_one_cpl_without_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_push && !cpl_read_r.has_data |-> cpl_first_r && cpl_last_r);

  a_slots_cover_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_push && cpl_read_r.from_buffer |-> (cpl_shift == '0
    ? cpl_lines == cpl_beats
    : cpl_lines == cpl_beats || cpl_lines == cpl_beats + 1'b1));
`endif

endmodule
