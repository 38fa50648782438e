// Payload side of the emission, reading buffer lines in address order into payload beats.
module tnb_npt_emit_data
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter  int TAGS        = tnb_pkg::TAGS,
    parameter  int TAG_W       = tnb_pkg::TAG_W,
    parameter  int PLD_DEPTH   = 8,
    localparam int SLOT_W      = $clog2(SLOT_LINES),
    localparam int LINE_W      = TAG_W + SLOT_W,
    localparam int LANE_W      = $clog2(BEAT_DW),
    localparam int COUNT_W     = 3,                     // lines or beats of a completion
    localparam int RING_W      = 4,                     // head ring slot
    localparam int PLD_COUNT_W = $clog2(PLD_DEPTH + 1)
    // verilator lint_on VARHIDDEN
) (
    input logic i_clk,
    input logic i_rst_n,
    // head of the command FIFO, one command per completion
    input logic i_cmd_valid,
    input logic i_cmd_buffer,  // data from the buffer
    input logic i_cmd_data,  // completion with data
    input logic [COUNT_W-1:0] i_cmd_count,  // lines, or all-ones beats
    input logic i_cmd_flush,  // extra slot for the last beat
    input logic i_cmd_start,  // first completion of the read
    input logic i_cmd_last,  // last completion of the read
    input logic [TAG_W-1:0] i_cmd_head_tag,
    input logic [SLOT_W-1:0] i_cmd_head_last_line,  // last line of the first piece
    input logic [TAG_W-1:0] i_cmd_head_next,  // tag of the second piece
    input logic [SLOT_W-1:0] i_cmd_line,  // first line of the read
    input logic [LANE_W-1:0] i_cmd_shift,  // lane of the read's first DW
    input logic i_cmd_answer_only,
    input logic i_cmd_gen,  // answer generation of the head tag at the take
    input logic [RING_W-1:0] i_cmd_slot,
    input logic i_cmd_hold,  // load no further command
    input logic [TAGS-1:0] i_read_gen,
    output logic o_cmd_pop,
    output logic o_seq_busy,
    output logic o_idle,  // no completion in the sequencer or stages
    // links of the piece after the current one
    output logic [TAG_W-1:0] o_link_tag,
    input logic [TAG_W-1:0] i_link_next,
    input logic [SLOT_W-1:0] i_link_last_line,
    output logic o_rd_valid,
    output logic [LINE_W-1:0] o_rd_line,
    input logic i_rd_stall,
    input logic [DATA_W-1:0] i_rd_data,
    output logic o_tag_done,  // a later piece's last line is read
    output logic o_head_done,  // the head tag is no longer read
    output logic [TAG_W-1:0] o_done_tag,
    output logic [RING_W-1:0] o_done_slot,
    output logic o_cpl_done,  // last beat of a completion pushed
    output logic o_cpl_done_beats,  // its beats are in the payload FIFO
    output logic o_pld_valid,
    output logic [DATA_W-1:0] o_pld_data,
    input logic i_pld_pop,
    output logic [PLD_COUNT_W-1:0] o_pld_count
);

  // How the slots of one completion are built
  typedef enum logic [1:0] {
    MODE_LINES   = 2'd0,  // one line per beat, lanes in place
    MODE_SHIFTED = 2'd1,  // first completion of a read that starts inside a line
    MODE_ONES    = 2'd2,  // all-ones beats, no buffer read
    MODE_EMPTY   = 2'd3   // completion without data
  } mode_e;

  // HELPERS
  // Lane i of the result is lane i + lanes of the input, four levels of 2:1 muxes
  function automatic logic [DATA_W-1:0] rotate_down(input logic [DATA_W-1:0] data,
                                                    input logic [LANE_W-1:0] lanes);
    logic [DATA_W-1:0] result;
    result = data;
    for (int level = 0; level < LANE_W; level++) begin
      if (lanes[level]) begin
        result = (result >> (32 << level)) | (result << (DATA_W - (32 << level)));
      end
    end
    return result;
  endfunction

  // SEQUENCER
  // One slot per cycle: a line read, a beat, or both. The first completion of a read
  // that starts inside a line builds beat k from lines k and k + 1, so it reads one
  // line ahead of its beats and may end with a beat slot that reads nothing.
  logic                    seq_valid_r;
  mode_e                   seq_mode_r;
  mode_e                   cmd_mode;
  logic  [    COUNT_W-1:0] seq_count_r;
  logic                    seq_flush_r;
  logic                    seq_last_r;
  logic  [    COUNT_W-1:0] seq_slot_r;
  logic  [      TAG_W-1:0] walk_tag_r;
  logic                    walk_head_r;  // the walk is in the read's first piece
  logic  [     SLOT_W-1:0] walk_last_r;  // last line of the current piece
  logic  [      TAG_W-1:0] walk_next_r;
  logic  [     SLOT_W-1:0] walk_line_r;
  logic  [     LANE_W-1:0] walk_shift_r;
  logic  [PLD_COUNT_W-1:0] credit_r;  // payload entries not yet promised to a beat

  logic                    slot_rd;
  logic                    slot_emit;
  logic                    slot_use_prev;
  logic                    slot_ones;
  logic                    slot_shifted;
  logic                    slot_done;  // last slot of the completion
  logic                    slot_in_lines;
  logic                    slot_piece_end;
  logic                    slot_head_done;
  logic                    slot_credit;
  logic                    seq_advance;
  logic                    seq_load;
  logic                    seq_quiet_r;  // completion of a recalled answer, skipped
  logic                    seq_answer_only_r;
  logic                    seq_gen_r;
  logic  [      TAG_W-1:0] seq_head_r;
  logic  [     RING_W-1:0] seq_ring_r;
  logic                    cmd_stale;
  logic                    walk_stale;

  // A recalled answer's completions still in the command FIFO are skipped without a read or a
  // beat, and the walk of one that is under way reports no more tags
  assign cmd_stale  = tnb_npt_pkg::stale(i_read_gen[i_cmd_head_tag], i_cmd_answer_only, i_cmd_gen);
  assign walk_stale = tnb_npt_pkg::stale(i_read_gen[seq_head_r], seq_answer_only_r, seq_gen_r);

  always_comb begin
    if (!i_cmd_data) begin
      cmd_mode = MODE_EMPTY;
    end else if (!i_cmd_buffer) begin
      cmd_mode = MODE_ONES;
    end else if (i_cmd_shift != '0) begin
      cmd_mode = MODE_SHIFTED;
    end else begin
      cmd_mode = MODE_LINES;
    end
  end

  always_comb begin
    slot_rd       = 1'b0;
    slot_emit     = 1'b0;
    slot_use_prev = 1'b0;
    slot_ones     = 1'b0;
    slot_shifted  = 1'b0;
    slot_done     = 1'b0;
    slot_in_lines = (seq_slot_r != seq_count_r);

    case (seq_mode_r)
      MODE_LINES: begin
        slot_rd   = 1'b1;
        slot_emit = 1'b1;
        slot_done = (seq_slot_r == seq_count_r - 1'b1);
      end
      MODE_SHIFTED: begin
        slot_rd       = slot_in_lines;
        slot_emit     = !slot_in_lines || (seq_slot_r != '0) || (seq_count_r == COUNT_W'(1));
        slot_use_prev = slot_in_lines && (seq_slot_r != '0);
        slot_shifted  = 1'b1;
        slot_done     = slot_in_lines ? (seq_slot_r == seq_count_r - 1'b1) && !seq_flush_r : 1'b1;
      end
      MODE_ONES: begin
        slot_emit = 1'b1;
        slot_ones = 1'b1;
        slot_done = (seq_slot_r == seq_count_r - 1'b1);
      end
      MODE_EMPTY: begin
        slot_done = 1'b1;
      end
      default: begin
        slot_done = 1'b1;
      end
    endcase

    // A piece is done with the read of its last line. The head piece of an answer
    // without buffer data is done with the answer's last completion.
    slot_piece_end = slot_rd && (walk_line_r == walk_last_r);
    slot_head_done = (slot_piece_end && walk_head_r)
        || (slot_done && seq_last_r && (seq_mode_r inside {MODE_ONES, MODE_EMPTY}));

    slot_credit = !slot_emit || (credit_r != '0);
    seq_advance = seq_valid_r && slot_credit && !(slot_rd && i_rd_stall);
    seq_load = i_cmd_valid && !i_cmd_hold && (!seq_valid_r || (seq_advance && slot_done));
  end

  assign o_cmd_pop  = seq_load;
  assign o_rd_valid = seq_valid_r && slot_rd && slot_credit;
  assign o_rd_line  = {walk_tag_r, walk_line_r};
  assign o_link_tag = walk_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_valid_r <= 1'b0;
      seq_slot_r  <= '0;
    end else if (seq_load) begin
      seq_valid_r <= 1'b1;
      seq_slot_r  <= '0;
    end else if (seq_advance && slot_done) begin
      seq_valid_r <= 1'b0;
    end else if (seq_advance) begin
      seq_slot_r <= seq_slot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_load) begin
      seq_mode_r        <= cmd_stale ? MODE_EMPTY : cmd_mode;
      seq_count_r       <= i_cmd_count;
      seq_flush_r       <= i_cmd_flush;
      seq_last_r        <= i_cmd_last;
      seq_quiet_r       <= cmd_stale;
      seq_answer_only_r <= i_cmd_answer_only;
      seq_gen_r         <= i_cmd_gen;
      seq_head_r        <= i_cmd_head_tag;
      seq_ring_r        <= i_cmd_slot;
    end
  end

  // LINE WALK
  // The walk runs across the completions of a read and steps to the next piece after
  // the last line of the current one.
  always_ff @(posedge i_clk) begin
    if (seq_load && i_cmd_start && !cmd_stale) begin
      walk_tag_r   <= i_cmd_head_tag;
      walk_head_r  <= 1'b1;
      walk_last_r  <= i_cmd_head_last_line;
      walk_next_r  <= i_cmd_head_next;
      walk_line_r  <= i_cmd_line;
      walk_shift_r <= i_cmd_shift;
    end else if (seq_advance && slot_rd) begin
      walk_line_r <= walk_line_r + 1'b1;
      if (slot_piece_end) begin
        walk_tag_r  <= walk_next_r;
        walk_head_r <= 1'b0;
        walk_last_r <= i_link_last_line;
        walk_next_r <= i_link_next;
      end
    end
  end

  // DONE TAGS
  // Reported in the cycle the last line is read. The parent releases the tag one cycle
  // later, when the line comes out of the buffer.
  assign o_tag_done  = seq_advance && slot_piece_end && !walk_head_r && !walk_stale;
  assign o_head_done = seq_advance && slot_head_done && !walk_stale;
  assign o_done_tag  = walk_tag_r;
  assign o_done_slot = seq_ring_r;

  // LINE DATA
  // Stage 1 takes the line from the buffer, stage 2 merges it with the line before and
  // rotates the lanes into payload order.
  logic              line_rd_r;
  logic              line_emit_r;
  logic              line_use_prev_r;
  logic              line_ones_r;
  logic              line_done_r;
  logic              line_quiet_r;
  logic              beat_quiet_r;
  logic [LANE_W-1:0] line_shift_r;
  logic              beat_emit_r;
  logic              beat_use_prev_r;
  logic              beat_ones_r;
  logic              beat_done_r;
  logic [LANE_W-1:0] beat_shift_r;
  logic [DATA_W-1:0] line_data_r;
  logic [DATA_W-1:0] prev_data_r;
  logic [DATA_W-1:0] beat_upper;
  logic [DATA_W-1:0] beat_merged;
  logic [DATA_W-1:0] beat_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_rd_r   <= 1'b0;
      line_emit_r <= 1'b0;
      line_done_r <= 1'b0;
      beat_emit_r <= 1'b0;
      beat_done_r <= 1'b0;
    end else begin
      line_rd_r   <= seq_advance && slot_rd;
      line_emit_r <= seq_advance && slot_emit;
      line_done_r <= seq_advance && slot_done;
      beat_emit_r <= line_emit_r;
      beat_done_r <= line_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_quiet_r <= line_quiet_r;
    if (seq_advance) begin
      line_quiet_r    <= seq_quiet_r;
      line_use_prev_r <= slot_use_prev;
      line_ones_r     <= slot_ones;
      line_shift_r    <= slot_shifted ? walk_shift_r : '0;
    end
    beat_use_prev_r <= line_use_prev_r;
    beat_ones_r     <= line_ones_r;
    beat_shift_r    <= line_shift_r;
    if (line_rd_r) begin
      line_data_r <= i_rd_data;
      prev_data_r <= line_data_r;
    end
  end

  // Lanes from the shift up come from the earlier line and the lanes below it from the
  // later one, so the rotation puts the read's DWs in payload order.
  assign beat_upper = beat_use_prev_r ? prev_data_r : line_data_r;

  always_comb begin
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      beat_merged[lane*32+:32] = (LANE_W'(lane) >= beat_shift_r) ? beat_upper[lane*32+:32]
                                                                 : line_data_r[lane*32+:32];
    end
    beat_data = beat_ones_r ? '1 : rotate_down(beat_merged, beat_shift_r);
  end

  assign o_cpl_done = beat_done_r;
  assign o_cpl_done_beats = !beat_quiet_r;
  assign o_seq_busy = seq_valid_r;
  assign o_idle = !seq_valid_r && !line_rd_r && !line_emit_r && !line_done_r && !beat_emit_r
      && !beat_done_r;

  // PAYLOAD FIFO
  logic                   pld_full;
  logic [PLD_COUNT_W-1:0] pld_free;

  tnb_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(PLD_DEPTH)
  ) u_pld_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (beat_emit_r),
      .i_data (beat_data),
      .i_pop  (i_pld_pop),
      .o_valid(o_pld_valid),
      .o_data (o_pld_data),
      .o_full (pld_full),
      .o_count(o_pld_count),
      .o_free (pld_free)
  );

  // An entry is promised when its beat leaves the sequencer, so a beat never waits
  // once its line is read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= PLD_COUNT_W'(PLD_DEPTH);
    end else begin
      credit_r <= credit_r - PLD_COUNT_W'(seq_advance && slot_emit) + PLD_COUNT_W'(i_pld_pop);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd_data |-> i_cmd_count != '0 && i_cmd_count <= COUNT_W'(MAX_PAYLOAD_BEATS));

  a_cmd_walk_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd_start |-> !$isunknown(
      {i_cmd_head_tag, i_cmd_head_last_line, i_cmd_line, i_cmd_shift}
  ));

  // The read's last line is the last line of its last piece
  a_read_ends_on_piece_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_advance && slot_rd && seq_last_r && seq_slot_r == seq_count_r - 1'b1 |-> slot_piece_end);

  a_rd_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && i_rd_stall |=> o_rd_valid && $stable(
      o_rd_line
  ));

  a_rd_line_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> !$isunknown(o_rd_line));

  a_payload_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PLD_COUNT_W'(credit_r + o_pld_count + PLD_COUNT_W'(line_emit_r) + PLD_COUNT_W'(beat_emit_r))
    == PLD_COUNT_W'(PLD_DEPTH) && credit_r <= PLD_COUNT_W'(PLD_DEPTH)
    && o_pld_count + pld_free == PLD_COUNT_W'(PLD_DEPTH));

  a_pld_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_emit_r |-> !pld_full || i_pld_pop);

  a_pld_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_pop |-> o_pld_valid);
`endif

endmodule
