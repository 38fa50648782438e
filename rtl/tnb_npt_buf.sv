// Completion buffer of the tag tracker, with the fill rotator and the emission read port.
module tnb_npt_buf
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS       = tnb_pkg::TAGS,
    parameter  int TAG_W      = tnb_pkg::TAG_W,
    localparam int LINE_W     = TAG_W + $clog2(SLOT_LINES),
    localparam int LINES      = TAGS * SLOT_LINES,
    localparam int BANK_LINES = LINES / BANKS
    // verilator lint_on VARHIDDEN
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_cpl_valid,
    input  logic              i_cpl_beat_valid,
    input  logic [DATA_W-1:0] i_cpl_beat_data,
    input  logic              i_cpl_beat_last,
    input  logic              i_cpl_abort,
    input  logic              i_fill_valid,
    input  logic [ TAG_W-1:0] i_fill_tag,
    input  logic [       6:0] i_fill_dw,           // address bits 8:2 of the part's first DW
    input  logic [       6:0] i_fill_dws,          // DWs of the part, 1..64
    output logic              o_part_written,
    output logic [ TAG_W-1:0] o_part_written_tag,
    input  logic              i_rd_valid,
    input  logic [LINE_W-1:0] i_rd_line,
    output logic              o_rd_stall,
    output logic [DATA_W-1:0] o_rd_data            // the cycle after the read is accepted
);

  localparam int LANE_W = $clog2(BEAT_DW);
  localparam int SLOT_W = $clog2(SLOT_LINES);
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_ADDR_W = LINE_W - BANK_W;
  localparam int BEAT_IDX_W = 3;  // beat of a part, held at 4 past the last legal beat
  localparam int DW_W = 7;

  // HELPERS
  // Lane i of the beat moves to lane i + lanes, four levels of 2:1 muxes
  function automatic logic [DATA_W-1:0] rotate_up(input logic [DATA_W-1:0] data,
                                                  input logic [LANE_W-1:0] lanes);
    logic [DATA_W-1:0] result;
    result = data;
    for (int level = 0; level < LANE_W; level++) begin
      if (lanes[level]) begin
        result = (result << (32 << level)) | (result >> (DATA_W - (32 << level)));
      end
    end
    return result;
  endfunction

  // CAPTURE
  // The first beat of a part arrives with its header and is still held here in the
  // next cycle, when the tag check answers with i_fill_valid.
  logic              cap_valid_r;
  logic              cap_first_r;
  logic              cap_last_r;
  logic [DATA_W-1:0] cap_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
      cap_first_r <= 1'b0;
      cap_last_r  <= 1'b0;
    end else begin
      cap_valid_r <= i_cpl_beat_valid;
      cap_first_r <= i_cpl_valid && i_cpl_beat_valid;
      cap_last_r  <= i_cpl_beat_valid && i_cpl_beat_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cpl_beat_valid) begin
      cap_data_r <= i_cpl_beat_data;
    end
  end

  // PART STATE
  logic                  part_active_r;
  logic                  part_active_nxt;
  logic [     TAG_W-1:0] part_tag_r;
  logic [      DW_W-1:0] part_dw_r;
  logic [           1:0] part_last_beat_r;  // beat that holds the last DW
  logic                  part_extra_r;  // a line follows the last beat
  logic [BEAT_IDX_W-1:0] part_beat_r;  // index of the next beat
  logic [BEAT_IDX_W-1:0] part_beat_nxt;

  logic [           2:0] fill_last_line;
  logic [           1:0] fill_last_beat;
  logic                  fill_extra;

  // Lines spanned minus one against beats minus one, both from the last DW
  assign fill_last_line = 3'(({3'b000, i_fill_dw[LANE_W-1:0]} + i_fill_dws - 7'd1) >> LANE_W);
  assign fill_last_beat = 2'((i_fill_dws - 7'd1) >> LANE_W);
  assign fill_extra     = (fill_last_line != {1'b0, fill_last_beat});

  // BEAT IN CAPTURE
  logic                  beat_active;
  logic [     TAG_W-1:0] beat_tag;
  logic [      DW_W-1:0] beat_dw;
  logic [           1:0] beat_last_beat;
  logic                  beat_extra;
  logic [BEAT_IDX_W-1:0] beat_index;
  logic                  beat_write;
  logic                  beat_final;
  logic [    SLOT_W-1:0] beat_line;
  logic [    DATA_W-1:0] beat_rotated;

  always_comb begin
    if (cap_first_r) begin
      beat_active    = i_fill_valid;
      beat_tag       = i_fill_tag;
      beat_dw        = i_fill_dw;
      beat_last_beat = fill_last_beat;
      beat_extra     = fill_extra;
      beat_index     = '0;
    end else begin
      beat_active    = part_active_r;
      beat_tag       = part_tag_r;
      beat_dw        = part_dw_r;
      beat_last_beat = part_last_beat_r;
      beat_extra     = part_extra_r;
      beat_index     = part_beat_r;
    end

    // Beats past the part's last DW come only with a Length that rx will abort, and
    // they are dropped so that they cannot overwrite the lines of an earlier part.
    beat_write = cap_valid_r && beat_active && (beat_index <= {1'b0, beat_last_beat});
    beat_final = beat_write && cap_last_r && (beat_index == {1'b0, beat_last_beat});
    beat_line = SLOT_W'(beat_dw[DW_W-1:LANE_W] + beat_index);
    beat_rotated = rotate_up(cap_data_r, beat_dw[LANE_W-1:0]);
  end

  always_comb begin
    part_active_nxt = part_active_r;
    part_beat_nxt   = part_beat_r;

    if (cap_valid_r) begin
      part_active_nxt = beat_active && !beat_final;
      part_beat_nxt   = (beat_index == BEAT_IDX_W'(MAX_PAYLOAD_BEATS)) ? beat_index : beat_index + 1'b1;
    end

    // A malformed part is aborted after its last beat, and its lines already written
    // are left as they are. It never reports part_written, so its tag times out.
    if (i_cpl_abort) begin
      part_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_active_r <= 1'b0;
      part_beat_r   <= '0;
    end else begin
      part_active_r <= part_active_nxt;
      part_beat_r   <= part_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_valid_r && cap_first_r) begin
      part_tag_r       <= i_fill_tag;
      part_dw_r        <= i_fill_dw;
      part_last_beat_r <= fill_last_beat;
      part_extra_r     <= fill_extra;
    end
  end

  // LINE WRITE
  // Line k of a part takes the lanes from the start lane up from beat k and the lanes
  // below it from beat k - 1. After the last beat one more line may hold the tail of
  // that beat, and it is written in the idle cycle that the next completion's header
  // beat leaves on RX.
  logic              wr_beat_r;
  logic              wr_done_r;  // the line completes its part
  logic              wr_extra_r;  // the tail line follows
  logic [LINE_W-1:0] wr_line_r;
  logic [LANE_W-1:0] wr_shift_r;
  logic [DATA_W-1:0] rot_r;
  logic [DATA_W-1:0] rot_prev_r;
  logic              tail_valid_r;
  logic [LINE_W-1:0] tail_line_r;

  logic              wr_en;
  logic [LINE_W-1:0] wr_line;
  logic [DATA_W-1:0] wr_data;
  logic              wr_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_beat_r    <= 1'b0;
      wr_done_r    <= 1'b0;
      wr_extra_r   <= 1'b0;
      tail_valid_r <= 1'b0;
    end else begin
      wr_beat_r    <= beat_write;
      wr_done_r    <= beat_final && !beat_extra;
      wr_extra_r   <= beat_final && beat_extra;
      tail_valid_r <= wr_beat_r && wr_extra_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_write) begin
      wr_line_r  <= {beat_tag, beat_line};
      wr_shift_r <= beat_dw[LANE_W-1:0];
      rot_r      <= beat_rotated;
    end
    if (wr_beat_r) begin
      rot_prev_r  <= rot_r;
      tail_line_r <= {wr_line_r[LINE_W-1:SLOT_W], wr_line_r[SLOT_W-1:0] + 1'b1};
    end
  end

  // The tail line reuses the lane merge: its low lanes come from the last beat, now in
  // rot_prev_r, and its other lanes lie outside the part.
  always_comb begin
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      wr_data[lane*32+:32] = (LANE_W'(lane) >= wr_shift_r) ? rot_r[lane*32+:32]
                                                           : rot_prev_r[lane*32+:32];
    end
  end

  assign wr_en       = wr_beat_r || tail_valid_r;
  assign wr_line     = tail_valid_r ? tail_line_r : wr_line_r;
  assign wr_complete = (wr_beat_r && wr_done_r) || tail_valid_r;

  // PART WRITTEN
  // Reported in the cycle after the last write, when a read of the line returns the new data
  logic             written_r;
  logic [TAG_W-1:0] written_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= 1'b0;
    end else begin
      written_r <= wr_complete;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_complete) begin
      written_tag_r <= wr_line[LINE_W-1:SLOT_W];
    end
  end

  assign o_part_written     = written_r;
  assign o_part_written_tag = written_tag_r;

  // BANKS
  // The fill write is never refused, so a read of the bank being written waits.
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] rd_bank;
  logic              rd_accept;
  logic [BANK_W-1:0] rd_bank_r;
  logic [DATA_W-1:0] bank_rdata[BANKS];

  assign wr_bank    = wr_line[BANK_W-1:0];
  assign rd_bank    = i_rd_line[BANK_W-1:0];
  assign o_rd_stall = i_rd_valid && wr_en && (wr_bank == rd_bank);
  assign rd_accept  = i_rd_valid && !o_rd_stall;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                   bank_we;
    logic                   bank_ce;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_we   = wr_en && (wr_bank == BANK_W'(bank));
    assign bank_ce   = i_rst_n && (bank_we || (rd_accept && (rd_bank == BANK_W'(bank))));
    assign bank_addr = bank_we ? wr_line[LINE_W-1:BANK_W] : i_rd_line[LINE_W-1:BANK_W];

    tnb_ram_1p #(
        .DEPTH(BANK_LINES),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (bank_ce),
        .i_we   (bank_we),
        .i_addr (bank_addr),
        .i_wdata(wr_data),
        .o_rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge i_clk) begin
    if (rd_accept) begin
      rd_bank_r <= rd_bank;
    end
  end

  // Read latency is one cycle: the data of a read accepted in cycle n is on o_rd_data in
  // cycle n + 1, straight from the bank's RAM output through the bank select.
  assign o_rd_data = bank_rdata[rd_bank_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic header_seen_r;
  logic rd_accept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_seen_r <= 1'b0;
      rd_accept_r   <= 1'b0;
    end else begin
      header_seen_r <= i_cpl_valid;
      rd_accept_r   <= rd_accept;
    end
  end

  // Completion input
  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_abort |-> !i_cpl_beat_valid && !i_cpl_valid);

  a_last_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_beat_last |-> i_cpl_beat_valid);

  a_fill_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> header_seen_r);

  a_fill_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> i_fill_dws != '0 && i_fill_dws <= 7'(MAX_PAYLOAD_DW));

  a_fill_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> !$isunknown(
      {i_fill_tag, i_fill_dw, i_fill_dws}
  ));

  // A part that ends cleanly ends on the beat that holds its last DW
  a_last_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid_r && beat_active && cap_last_r |-> beat_index == {1'b0, beat_last_beat});

  // Write port
  a_one_write_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_beat_r && tail_valid_r));

  a_tail_after_final_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> $past(wr_beat_r));

  a_write_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> !$isunknown(wr_line));

  // Read port
  a_read_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !$isunknown(i_rd_line));

  a_stall_only_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_stall |-> i_rd_valid);

  // The emission reads a tag only after every part of it was written
  a_no_read_of_line_in_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid && wr_en |-> i_rd_line != wr_line);

  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_accept_r |-> !$isunknown(rd_bank_r));
`endif

endmodule
