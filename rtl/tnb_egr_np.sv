// Read source of the egress, splitting the eligible read at the far side's read request size.
module tnb_egr_np
  import tnb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_state_t                i_cfg_state,
    input  logic                      i_valid,
    input  np_desc_t                  i_desc,
    output logic                      o_pop,             // last piece issued, or read abandoned
    input  logic                      i_abandon,         // the tag tracker ended the read
    input  logic                      i_event,
    input  logic                      i_hold,            // take no new head this cycle
    output logic                      o_head_issued,     // a piece of the head has been issued
    output logic                      o_empty,
    input  logic                      i_grant,
    output logic                      o_stage_valid,
    output tlp_hdr_t                  o_stage_hdr,       // tag field zero, filled in at the grant
    output logic                      o_stage_4dw,
    output npt_issue_t                o_stage_issue,
    output logic       [LENGTH_W-1:0] o_need_dw,
    output logic       [LENGTH_W-1:0] o_need_dw_granted
);

  localparam int SPAN_W = 8;  // DWs of a piece, 1..128
  localparam int LEFT_W = LENGTH_W + 1;  // DWs of a read, 1..1024
  localparam int READ_BYTES_W = 13;

  // BYTE ENABLE HELPERS
  // Bytes below the first enabled byte, 3 when none is enabled
  function automatic logic [1:0] skip_below(input logic [2:0] be_low);
    return be_low[0] ? 2'd0 : be_low[1] ? 2'd1 : be_low[2] ? 2'd2 : 2'd3;
  endfunction

  // Bytes above the last enabled byte, 0 when none is enabled
  function automatic logic [1:0] skip_above(input logic [3:0] be);
    return be[3] ? 2'd0 : be[2] ? 2'd1 : be[1] ? 2'd2 : be[0] ? 2'd3 : 2'd0;
  endfunction

  function automatic logic [1:0] first_byte(input logic [3:0] be);
    return (be == 4'h0) ? 2'd0 : skip_below(be[2:0]);
  endfunction

  // READ REGISTER
  // The read at the NP head is copied here and stays in the queue until its last piece is issued.
  typedef struct packed {
    logic [63:12]            upper;
    logic                    long_header;
    logic [3:0]              first_be;
    logic [3:0]              last_be;
    logic [2:0]              tc;
    logic                    ido;
    logic                    ro;            // as received
    logic                    ns;
    logic                    ro_out;        // as sent, after this side's enables
    logic                    ns_out;
    logic [15:0]             own_id;
    logic [15:0]             requester_id;
    logic [9:0]              tag;
    logic [11:0]             read_addr;
    logic [READ_BYTES_W-1:0] read_bytes;
    logic [COST_W-1:0]       cost;
    logic [SPAN_W-1:0]       step;          // DWs of a whole piece
  } read_t;

  logic               busy_r;  // head copied and not popped yet
  logic               busy_nxt;
  logic               open_r;  // first piece issued, last one not
  logic               open_nxt;
  read_t              read_r;
  logic               split_r;  // pieces left to cut
  logic               split_nxt;
  logic               first_r;
  logic               first_nxt;
  logic  [      11:2] next_dw_r;
  logic  [      11:2] next_dw_nxt;
  logic  [LEFT_W-1:0] left_r;
  logic  [LEFT_W-1:0] left_nxt;
  logic  [SPAN_W-1:0] span_r;  // DWs to the next piece boundary
  logic  [SPAN_W-1:0] span_nxt;

  logic               take;
  logic               abandon;
  logic               drop;
  read_t              incoming_read;
  logic  [LEFT_W-1:0] desc_dws;
  logic  [SPAN_W-1:0] desc_step;
  logic  [SPAN_W-1:0] desc_span;
  logic  [       3:0] desc_end_be;

  // A read with no piece issued is dropped on the event and left to the queue, which pops it itself.
  // No head is taken in the event cycle or the next, while the queue applies its marks.
  assign take = i_valid && !busy_r && !i_hold;
  assign abandon = i_abandon && open_r;
  assign drop = i_event && busy_r && !open_r;

  assign desc_dws = (i_desc.length == '0) ? LEFT_W'(1024) : LEFT_W'(i_desc.length);
  assign desc_step = SPAN_W'(piece_bytes_max(i_cfg_state.mrrs) >> 2);
  assign desc_span = desc_step - (SPAN_W'(i_desc.address[8:2]) & (desc_step - 1'b1));
  assign desc_end_be = (i_desc.length == LENGTH_W'(1)) ? i_desc.first_be : i_desc.last_be;

  always_comb begin
    incoming_read = '0;
    incoming_read.upper = i_desc.address[63:12];
    incoming_read.long_header = (i_desc.address[63:32] != '0);
    incoming_read.first_be = i_desc.first_be;
    incoming_read.last_be = i_desc.last_be;
    incoming_read.tc = i_desc.tc;
    incoming_read.ido = i_desc.ido;
    incoming_read.ro = i_desc.ro;
    incoming_read.ns = i_desc.ns;
    incoming_read.ro_out = i_desc.ro && i_cfg_state.ro_enable;
    incoming_read.ns_out = i_desc.ns && i_cfg_state.ns_enable;
    incoming_read.own_id = i_cfg_state.id;
    incoming_read.requester_id = i_desc.requester_id;
    incoming_read.tag = i_desc.tag;
    incoming_read.read_addr = {i_desc.address[11:2], first_byte(i_desc.first_be)};
    incoming_read.read_bytes = {desc_dws, 2'b00} - READ_BYTES_W'(skip_below(i_desc.first_be[2:0])) -
        READ_BYTES_W'(skip_above(desc_end_be));
    incoming_read.cost = i_desc.cost;
    incoming_read.step = desc_step;
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      read_r <= incoming_read;
    end
  end

  // PIECE CUT
  // One piece per cycle. Every piece after the first starts on a boundary, so the only arithmetic
  // is a compare and a subtract of the DWs left against the span to the next boundary.
  logic              piece_valid_r;
  logic              piece_valid_nxt;
  logic [      11:2] piece_dw_r;
  logic [SPAN_W-1:0] piece_dws_r;
  logic              piece_first_r;
  logic              piece_last_r;
  logic              cut;
  logic              cut_last;
  logic              push;
  logic              ready;

  assign cut_last = (left_r <= LEFT_W'(span_r));
  assign cut = split_r && (!piece_valid_r || push) && !abandon && !drop;
  assign push = piece_valid_r && ready && !abandon && !drop;

  always_comb begin
    busy_nxt        = busy_r;
    open_nxt        = open_r;
    split_nxt       = split_r;
    first_nxt       = first_r;
    next_dw_nxt     = next_dw_r;
    left_nxt        = left_r;
    span_nxt        = span_r;
    piece_valid_nxt = piece_valid_r;

    if (take) begin
      busy_nxt    = 1'b1;
      split_nxt   = 1'b1;
      first_nxt   = 1'b1;
      next_dw_nxt = i_desc.address[11:2];
      left_nxt    = desc_dws;
      span_nxt    = desc_span;
    end

    if (cut) begin
      split_nxt   = !cut_last;
      first_nxt   = 1'b0;
      next_dw_nxt = next_dw_r + 10'(span_r);
      left_nxt    = left_r - LEFT_W'(span_r);
      span_nxt    = read_r.step;
    end

    if (cut) begin
      piece_valid_nxt = 1'b1;
    end else if (push) begin
      piece_valid_nxt = 1'b0;
    end

    if (i_grant && o_stage_issue.first) begin
      open_nxt = 1'b1;
    end

    if (o_pop) begin
      busy_nxt = 1'b0;
      open_nxt = 1'b0;
    end

    if (abandon || drop) begin
      split_nxt       = 1'b0;
      piece_valid_nxt = 1'b0;
    end

    if (drop) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      open_r        <= 1'b0;
      split_r       <= 1'b0;
      first_r       <= 1'b0;
      piece_valid_r <= 1'b0;
    end else begin
      busy_r        <= busy_nxt;
      open_r        <= open_nxt;
      split_r       <= split_nxt;
      first_r       <= first_nxt;
      piece_valid_r <= piece_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    next_dw_r <= next_dw_nxt;
    left_r    <= left_nxt;
    span_r    <= span_nxt;
    if (cut) begin
      piece_dw_r    <= next_dw_r;
      piece_dws_r   <= cut_last ? SPAN_W'(left_r) : span_r;
      piece_first_r <= first_r;
      piece_last_r  <= cut_last;
    end
  end

  // PIECE HEADER
  // A piece of one DW carries the enables of that DW as its First DW BE and a Last DW BE of 0.
  typedef struct packed {
    tlp_hdr_t   hdr;
    logic       long_header;
    npt_issue_t issue;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  logic                one_dw;
  logic         [ 3:0] piece_first_be;
  logic         [ 3:0] piece_last_be;
  logic         [ 3:0] piece_end_be;
  logic         [63:2] piece_address;
  tlp_dw0_t            dw0;
  tlp_req_dw1_t        dw1;
  entry_t              incoming;
  entry_t              head;

  assign one_dw = (piece_dws_r == SPAN_W'(1));
  assign piece_first_be = piece_first_r ? read_r.first_be : one_dw ? read_r.last_be : 4'hF;
  assign piece_last_be = one_dw ? 4'h0 : piece_last_r ? read_r.last_be : 4'hF;
  assign piece_end_be = one_dw ? piece_first_be : piece_last_be;
  assign piece_address = {read_r.upper, piece_dw_r};

  always_comb begin
    dw0              = '0;
    dw0.fmt          = read_r.long_header ? FMT_4DW : FMT_3DW;
    dw0.kind         = TYPE_MEM;
    dw0.tc           = read_r.tc;
    dw0.ido          = read_r.ido;
    dw0.ro           = read_r.ro_out;
    dw0.ns           = read_r.ns_out;
    dw0.length       = LENGTH_W'(piece_dws_r);

    dw1              = '0;
    dw1.requester_id = read_r.own_id;
    dw1.first_be     = piece_first_be;
    dw1.last_be      = piece_last_be;

    incoming         = '0;
    incoming.hdr[0]  = dw0;
    incoming.hdr[1]  = dw1;
    if (read_r.long_header) begin
      incoming.hdr[2] = piece_address[63:32];
      incoming.hdr[3] = {piece_address[31:2], 2'b00};
    end else begin
      incoming.hdr[2] = {piece_address[31:2], 2'b00};
    end
    incoming.long_header = read_r.long_header;

    incoming.issue.first = piece_first_r;
    incoming.issue.last = piece_last_r;
    incoming.issue.piece_dw = piece_dw_r;
    incoming.issue.piece_dws = piece_dws_r;
    incoming.issue.piece_la = {piece_dw_r[6:2], first_byte(piece_first_be)};
    incoming.issue.piece_bytes = {piece_dws_r, 2'b00} - 10'(skip_below(piece_first_be[2:0])) -
        10'(skip_above(piece_end_be));
    incoming.issue.requester_id = read_r.requester_id;
    incoming.issue.tag = read_r.tag;
    incoming.issue.tc = read_r.tc;
    incoming.issue.ido = read_r.ido;
    incoming.issue.ro = read_r.ro;
    incoming.issue.ns = read_r.ns;
    incoming.issue.read_addr = read_r.read_addr;
    incoming.issue.read_bytes = read_r.read_bytes;
    incoming.issue.cost = piece_first_r ? read_r.cost : '0;
  end

  logic unused_marked;

  // STAGE
  // An abandoned read drops its staged pieces, but a piece granted in that cycle still leaves.
  tnb_egr_stage #(
      .WIDTH(ENTRY_W)
  ) u_stage (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (push),
      .i_entry          (incoming),
      .i_need_dw        ('0),
      .o_ready          (ready),
      .i_grant          (i_grant),
      .i_flush          (abandon || drop),
      .i_mark_in        (1'b0),
      .i_mark           (1'b0),
      .o_marked         (unused_marked),
      .o_valid          (o_stage_valid),
      .o_entry          (head),
      .o_need_dw        (o_need_dw),
      .o_need_dw_granted(o_need_dw_granted)
  );

  assign o_stage_hdr   = head.hdr;
  assign o_stage_4dw   = head.long_header;
  assign o_stage_issue = head.issue;
  assign o_pop         = (i_grant && head.issue.last) || abandon;
  assign o_head_issued = open_r;
  assign o_empty       = !busy_r;

  // Only the read request size, attribute enables and ID of the configuration state are used
  logic unused_cfg_state;

  assign unused_cfg_state = ^{i_cfg_state.bar0_base, i_cfg_state.bar2_base, i_cfg_state.bar4_base,
                              i_cfg_state.mem_enable, i_cfg_state.master_enable, i_cfg_state.mps,
                              i_cfg_state.ext_tag, i_cfg_state.msix_enable, i_cfg_state.msix_mask,
                              i_desc.stamp};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Running totals of the pieces issued for the read being issued. The bytes add up only when the
  // enables are contiguous, which PCIe requires of every read but a one-DW or aligned two-DW one.
  logic [READ_BYTES_W-1:0] sva_bytes_r;
  logic [READ_BYTES_W-1:0] sva_bytes;
  logic [        LEFT_W:0] sva_dws_r;
  logic [        LEFT_W:0] sva_dws;
  logic [            11:2] sva_next_dw_r;
  logic [      LEFT_W-1:0] sva_read_dws_r;
  logic                    sva_regular_r;

  assign sva_bytes = (o_stage_issue.first ? '0 : sva_bytes_r) +
      READ_BYTES_W'(o_stage_issue.piece_bytes);
  assign sva_dws = (o_stage_issue.first ? '0 : sva_dws_r) + (LEFT_W + 1)'(o_stage_issue.piece_dws);

  always_ff @(posedge i_clk) begin
    if (take) begin
      sva_read_dws_r <= desc_dws;
      sva_regular_r  <= (i_desc.length == LENGTH_W'(1)) ||
          (i_desc.length == LENGTH_W'(2) && !i_desc.address[2]) ||
          ((i_desc.first_be inside {4'hF, 4'hE, 4'hC, 4'h8}) &&
           (i_desc.last_be inside {4'hF, 4'h7, 4'h3, 4'h1}));
    end
    if (i_grant) begin
      sva_bytes_r   <= sva_bytes;
      sva_dws_r     <= sva_dws;
      sva_next_dw_r <= o_stage_issue.piece_dw + 10'(o_stage_issue.piece_dws);
    end
  end

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> i_valid && $stable(i_desc));

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |-> i_valid && busy_r);

  a_no_grant_at_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> !i_grant);

  a_drop_not_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !o_pop);

  a_dropped_read_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop |=> !busy_r && !o_stage_valid && !piece_valid_r && !split_r);

  a_issued_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event && open_r && !o_pop |=> busy_r && o_head_issued);

  a_abandon_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon |-> open_r);

  a_desc_enables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_desc.length != LENGTH_W'(1) |-> i_desc.first_be != '0 && i_desc.last_be != '0);

  a_desc_one_dw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_desc.length == LENGTH_W'(1) |-> i_desc.last_be == '0);

  a_desc_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> 13'(i_desc.address[11:2]) + 13'(desc_dws) <= 13'd1024);

  a_piece_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_valid_r |-> piece_dws_r != '0 && piece_dws_r <= read_r.step);

  a_piece_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_valid_r |-> 11'(piece_dw_r & 10'(read_r.step - 1'b1)) + 11'(piece_dws_r) <=
      11'(read_r.step));

  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant |-> o_stage_issue.first == !open_r);

  a_pieces_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant && !o_stage_issue.first |-> o_stage_issue.piece_dw == sva_next_dw_r);

  a_bytes_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant && o_stage_issue.last && sva_regular_r |-> sva_bytes == o_stage_issue.read_bytes);

  a_dws_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant && o_stage_issue.last |-> sva_dws == (LEFT_W + 1)'(sva_read_dws_r));

  a_cost_with_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant && o_stage_issue.first |-> o_stage_issue.cost == read_r.cost);

  a_piece_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stage_valid |-> o_stage_issue.piece_bytes != '0 &&
      o_stage_issue.piece_bytes <= {o_stage_issue.piece_dws, 2'b00});
`endif

endmodule
