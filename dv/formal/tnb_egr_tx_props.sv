// Order, framing and payload of the TLPs granted to tnb_egr_tx, checked at its ports.
module tnb_egr_tx_props
  import tnb_pkg::*;
#(
    parameter int SOURCES = 6,
    parameter int SRC_FORWARDED = 3,
    parameter logic [SOURCES-1:0] SOURCE_FIFO = '0,
    parameter int QUEUE = 6,  // above the TLPs the unit holds before their header leaves
    parameter int POPS = 8,  // FIFO beats popped ahead of the port, per FIFO
    parameter int REFUNDS = 3,
    localparam int QUEUE_W = $clog2(QUEUE + 1),
    localparam int POP_W = $clog2(POPS),
    localparam int SOURCE_W = $clog2(SOURCES)
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic     [ DATA_W-1:0]               i_tx_tdata,
    input logic                                 i_tx_tlast,
    input logic                                 i_tx_tvalid,
    input logic                                 i_tx_tready,
    input logic                                 i_decide,
    input logic     [SOURCES-1:0]               i_grant,
    input tlp_hdr_t                             i_stage_hdr     [SOURCES],
    input logic     [BEATS_W-1:0]               i_stage_beats   [SOURCES],
    input logic     [       63:0]               i_stage_data    [SOURCES],
    input logic                                 i_pld_valid,
    input logic     [ DATA_W-1:0]               i_pld_data,
    input logic                                 i_pld_pop,
    input logic     [BEATS_W-1:0]               i_pld_withdrawn,
    input logic                                 i_fcpl_pld_valid,
    input logic     [ DATA_W-1:0]               i_fcpl_pld_data,
    input logic                                 i_fcpl_pld_pop,
    input logic                                 i_link_reset,
    input logic                                 i_link_cut,
    input logic                                 i_link_failed,
    input logic                                 i_waiting,
    input logic     [REFUNDS-1:0]               i_refund_valid,
    input logic     [REFUNDS-1:0][LENGTH_W-1:0] i_refund_dw
);

  // The proof assumes that the TLPs queued at once differ in their signature, so that a header on
  // the port names one of them, and follows only the low bits of payload beats. Simulation takes
  // the whole address to the same end.
`ifdef FORMAL
  localparam int SIG_W = 4;
  localparam int BYTE_W = 4;
`else
  localparam int SIG_W = 82;
  localparam int BYTE_W = 8;
`endif
  localparam int NUM_W = 8;
  localparam int LEDGER_DW_W = NUM_W + LENGTH_W;
  localparam logic [1:0] KIND_POSTED = 2'd0;  // payload from the posted FIFO
  localparam logic [1:0] KIND_FORWARDED = 2'd1;  // payload from the forwarded completion FIFO
  localparam logic [1:0] KIND_INLINE = 2'd2;

  typedef struct packed {
    logic [SIG_W-1:0]   sig;       // header bits that tell queued TLPs apart
    logic [BEATS_W-1:0] beats;
    logic [1:0]         kind;
    logic [NUM_W-1:0]   base;      // number of its first FIFO beat
    logic [BYTE_W-1:0]  data;      // low bits of an inline payload
    logic               optional;  // pending when a cut came, may never leave
  } entry_t;

  function automatic logic [SIG_W-1:0] signature(input tlp_hdr_t hdr);
`ifdef FORMAL
    return hdr[2][SIG_W-1:0];
`else
    return {hdr[0][31:24], hdr[0][LENGTH_W-1:0], hdr[2], hdr[3]};
`endif
  endfunction

  // GRANTED TLP
  logic                    granted;
  tlp_hdr_t                granted_hdr;
  logic     [ BEATS_W-1:0] granted_beats;
  logic     [        63:0] granted_data;
  logic     [SOURCE_W-1:0] granted_source;
  logic     [         1:0] granted_kind;
  logic                    stage_legal;

  always_comb begin
    granted        = 1'b0;
    granted_hdr    = '0;
    granted_beats  = '0;
    granted_data   = '0;
    granted_source = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (i_grant[s]) begin
        granted        = 1'b1;
        granted_hdr    = i_stage_hdr[s];
        granted_beats  = i_stage_beats[s];
        granted_data   = i_stage_data[s];
        granted_source = SOURCE_W'(s);
      end
    end
    granted_kind = (!SOURCE_FIFO[granted_source] || (granted_beats == '0)) ? KIND_INLINE :
        (granted_source == SOURCE_W'(SRC_FORWARDED)) ? KIND_FORWARDED : KIND_POSTED;
  end

  // A staged TLP has as many beats as its Length asks for, and an inline payload is at most two DWs
  tlp_dw0_t granted_dw0;
  logic     granted_has_data;

  assign granted_dw0 = tlp_dw0_t'(granted_hdr[0]);
  assign granted_has_data = fmt_has_data(granted_dw0.fmt);

  always_comb begin
    stage_legal = 1'b1;
    if (granted) begin
      if (SOURCE_FIFO[granted_source]) begin
        stage_legal = granted_has_data ?
            (granted_dw0.length != '0) && (granted_dw0.length <= LENGTH_W'(MAX_PAYLOAD_DW)) &&
            (7'(granted_beats) == length_beats(granted_dw0.length)) : (granted_beats == '0);
      end else begin
        stage_legal = granted_has_data ?
            (granted_dw0.length != '0) && (granted_dw0.length <= LENGTH_W'(2)) &&
            (granted_beats == BEATS_W'(1)) : (granted_beats == '0);
      end
    end
  end

  // FIFO BEATS
  // Beats owed by granted TLPs are numbered per FIFO. The low byte of each popped beat is kept
  // under its number, so that a payload beat on the port can be matched to its FIFO beat. A
  // chosen write discarded by an event leaves its beats to the trim of the posted FIFO, so they
  // are taken off the count in the cycle it is marked discarded, ahead of the trim. It is the
  // last write granted.
  logic [NUM_W-1:0] posted_granted_r;
  logic [NUM_W-1:0] posted_popped_r;
  logic [NUM_W-1:0] forwarded_granted_r;
  logic [NUM_W-1:0] forwarded_popped_r;
  logic [POPS-1:0][BYTE_W-1:0] posted_seen_r;
  logic [POPS-1:0][BYTE_W-1:0] forwarded_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posted_granted_r    <= '0;
      posted_popped_r     <= '0;
      forwarded_granted_r <= '0;
      forwarded_popped_r  <= '0;
    end else begin
      if (granted && (granted_kind == KIND_POSTED)) begin
        posted_granted_r <= posted_granted_r + NUM_W'(granted_beats);
      end else begin
        posted_granted_r <= posted_granted_r - NUM_W'(i_pld_withdrawn);
      end
      if (granted && (granted_kind == KIND_FORWARDED)) begin
        forwarded_granted_r <= forwarded_granted_r + NUM_W'(granted_beats);
      end
      posted_popped_r    <= posted_popped_r + NUM_W'(i_pld_pop);
      forwarded_popped_r <= forwarded_popped_r + NUM_W'(i_fcpl_pld_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pld_pop) begin
      posted_seen_r[posted_popped_r[POP_W-1:0]] <= i_pld_data[BYTE_W-1:0];
    end
    if (i_fcpl_pld_pop) begin
      forwarded_seen_r[forwarded_popped_r[POP_W-1:0]] <= i_fcpl_pld_data[BYTE_W-1:0];
    end
  end

  logic posted_owed;
  logic forwarded_owed;
  logic fifo_ready;
  logic pops_owed;

  assign posted_owed = (posted_granted_r != posted_popped_r);
  assign forwarded_owed = (forwarded_granted_r != forwarded_popped_r);
  assign fifo_ready = (!posted_owed || i_pld_valid) && (!forwarded_owed || i_fcpl_pld_valid);
  assign pops_owed = (!i_pld_pop || posted_owed) && (!i_fcpl_pld_pop || forwarded_owed);

  // PENDING TLPS
  // Every grant enters the queue. A cut makes every queued TLP optional. A header on the port must
  // be the oldest queued TLP, or a later one if every TLP before it is optional, and it leaves the
  // queue with those before it. Optional TLPs are let go once no TLP waits.
  entry_t [QUEUE-1:0] queue_r;
  logic [QUEUE_W-1:0] queue_count_r;

  logic beat;
  logic in_tlp_r;
  logic header_beat;
  logic payload_beat;
  logic cut;

  assign beat = i_tx_tvalid && i_tx_tready;
  assign header_beat = beat && !in_tlp_r;
  assign payload_beat = beat && in_tlp_r;
  assign cut = i_link_cut || i_link_failed;

  logic   [  QUEUE-1:0] match;
  logic                 header_matched;
  logic   [QUEUE_W-1:0] match_index;
  entry_t               matched;

  always_comb begin
    header_matched = 1'b0;
    match_index    = '0;
    matched        = '0;
    for (int q = 0; q < QUEUE; q++) begin
      match[q] = (QUEUE_W'(q) < queue_count_r) &&
          (queue_r[q].sig == signature(tlp_hdr_t'(i_tx_tdata[HDR_W-1:0])));
    end
    for (int q = QUEUE - 1; q >= 0; q--) begin
      if (match[q]) begin
        header_matched = 1'b1;
        match_index    = QUEUE_W'(q);
        matched        = queue_r[q];
      end
    end
    for (int q = 0; q < QUEUE; q++) begin
      if (header_matched && (QUEUE_W'(q) < match_index) && !queue_r[q].optional) begin
        header_matched = 1'b0;
      end
    end
  end

  entry_t               incoming;
  logic   [QUEUE_W-1:0] removed;
  logic   [QUEUE_W-1:0] kept;
  entry_t [  QUEUE-1:0] queue_nxt;

  always_comb begin
    incoming.sig      = signature(granted_hdr);
    incoming.beats    = granted_beats;
    incoming.kind     = granted_kind;
    incoming.base     = (granted_kind == KIND_FORWARDED) ? forwarded_granted_r : posted_granted_r;
    incoming.data     = granted_data[BYTE_W-1:0];
    incoming.optional = 1'b0;

    removed           = header_beat && header_matched ? match_index + 1'b1 : '0;
    if (!i_waiting) begin
      removed = queue_count_r;
    end

    // The unit holds fewer than QUEUE TLPs, so when a grant finds the queue full its oldest entry
    // was cut and is let go
    if (granted && (queue_count_r - removed == QUEUE_W'(QUEUE)) && queue_r[removed].optional) begin
      removed = removed + 1'b1;
    end
    kept = queue_count_r - removed;

    queue_nxt = '0;
    for (int q = 0; q < QUEUE; q++) begin
      if ((q + int'(removed)) < QUEUE) begin
        queue_nxt[q] = queue_r[q+int'(removed)];
      end
      if (cut) begin
        queue_nxt[q].optional = 1'b1;
      end
    end
    if (granted && (kept < QUEUE_W'(QUEUE))) begin
      queue_nxt[kept] = incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= kept + QUEUE_W'(granted && (kept < QUEUE_W'(QUEUE)));
    end
  end

  // TLP ON THE PORT
  logic [BEATS_W-1:0] left_r;  // payload beats still to come
  logic [  NUM_W-1:0] next_r;  // FIFO number of the next payload beat
  logic [        1:0] kind_r;
  logic [ BYTE_W-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_cut) begin
      in_tlp_r <= 1'b0;
    end else if (beat) begin
      in_tlp_r <= !i_tx_tlast;
    end
    if (header_beat) begin
      left_r <= matched.beats;
      next_r <= matched.base;
      kind_r <= matched.kind;
      data_r <= matched.data;
    end else if (payload_beat) begin
      left_r <= left_r - 1'b1;
      next_r <= next_r + 1'b1;
    end
  end

  // CREDIT LEDGER
  // Every granted TLP either has its header taken by the port or is refunded, once, with the
  // payload DWs of its header. Both counts are back to zero whenever the unit holds no header and
  // no refund is on its way. This is checked in simulation only, because it made the bounded proof
  // miss its time limit.
  logic [NUM_W-1:0] ledger_tlps_r;
  logic [NUM_W-1:0] ledger_tlps_nxt;
  logic [LEDGER_DW_W-1:0] ledger_dw_r;
  logic [LEDGER_DW_W-1:0] ledger_dw_nxt;
  tlp_dw0_t port_dw0;
  logic ledger_settled;

  assign port_dw0 = tlp_dw0_t'(i_tx_tdata[31:0]);

  always_comb begin
    ledger_tlps_nxt = ledger_tlps_r + NUM_W'(granted) - NUM_W'(header_beat);
    ledger_dw_nxt   = ledger_dw_r;
    if (granted && granted_has_data) begin
      ledger_dw_nxt = ledger_dw_nxt + LEDGER_DW_W'(granted_dw0.length);
    end
    if (header_beat && fmt_has_data(port_dw0.fmt)) begin
      ledger_dw_nxt = ledger_dw_nxt - LEDGER_DW_W'(port_dw0.length);
    end
    for (int r = 0; r < REFUNDS; r++) begin
      if (i_refund_valid[r]) begin
        ledger_tlps_nxt = ledger_tlps_nxt - 1'b1;
        ledger_dw_nxt   = ledger_dw_nxt - LEDGER_DW_W'(i_refund_dw[r]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ledger_tlps_r <= '0;
      ledger_dw_r   <= '0;
    end else begin
      ledger_tlps_r <= ledger_tlps_nxt;
      ledger_dw_r   <= ledger_dw_nxt;
    end
  end

  assign ledger_settled = i_waiting || (i_refund_valid != '0) ||
      ((ledger_tlps_r == '0) && (ledger_dw_r == '0));

  // RULES
  logic header_known;
  logic header_last;
  logic payload_last;
  logic payload_owned;
  logic queue_room;
  logic waits_when_queued;
  logic no_grant_after_data;
  logic data_granted_r;

  logic [NUM_W-1:0] posted_behind;
  logic [NUM_W-1:0] forwarded_behind;

  assign header_known = !header_beat || header_matched;
  assign header_last = !header_beat || !header_matched || (i_tx_tlast == (matched.beats == '0));
  assign payload_last = !payload_beat ||
      ((left_r != '0) && (i_tx_tlast == (left_r == BEATS_W'(1))));

  // The FIFO beat must have been popped, and be one of the last POPS popped
  assign posted_behind = posted_popped_r - next_r;
  assign forwarded_behind = forwarded_popped_r - next_r;

  always_comb begin
    payload_owned = 1'b1;
    if (payload_beat) begin
      case (kind_r)
        KIND_POSTED:
        payload_owned = (posted_behind != '0) && (posted_behind <= NUM_W'(POPS)) &&
            (i_tx_tdata[BYTE_W-1:0] == posted_seen_r[next_r[POP_W-1:0]]);
        KIND_FORWARDED:
        payload_owned = (forwarded_behind != '0) && (forwarded_behind <= NUM_W'(POPS)) &&
            (i_tx_tdata[BYTE_W-1:0] == forwarded_seen_r[next_r[POP_W-1:0]]);
        default: payload_owned = (i_tx_tdata[BYTE_W-1:0] == data_r);
      endcase
    end
  end

  assign queue_room = !granted || (kept < QUEUE_W'(QUEUE));
  always_comb begin
    waits_when_queued = 1'b1;
    for (int q = 0; q < QUEUE; q++) begin
      if ((QUEUE_W'(q) < queue_count_r) && !queue_r[q].optional && !i_waiting) begin
        waits_when_queued = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_granted_r <= 1'b0;
    end else begin
      data_granted_r <= granted && (granted_beats != '0);
    end
  end

  // The credit gate charges data a cycle after the grant, so no grant may follow one with payload
  assign no_grant_after_data = !data_granted_r || !i_decide;

  // A write is discarded only while it is the last one granted
  logic withdrawn_alone;

  assign withdrawn_alone = !granted || (i_pld_withdrawn == '0);

  // ENVIRONMENT
  logic grant_legal;
  logic signature_new;

  always_comb begin
    signature_new = 1'b1;
    for (int q = 0; q < QUEUE; q++) begin
      if (granted && (QUEUE_W'(q) < queue_count_r) && (queue_r[q].sig == incoming.sig)) begin
        signature_new = 1'b0;
      end
    end
  end
  logic cut_legal;

  // Nothing is granted in the cycle of a cut or while the link is in reset
  assign grant_legal = ((i_grant & (i_grant - 1'b1)) == '0) && (!granted || (i_decide && !cut)) &&
      stage_legal;

  // The port is cut only by a link reset or a link failure. A failure by the side's own stall
  // discards the chosen TLP without a cut, once until a header is taken or the link resets.
  logic stall_discard;
  logic stall_armed_r;

  assign stall_discard = i_link_failed && !i_link_cut;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || header_beat || i_link_reset) begin
      stall_armed_r <= 1'b1;
    end else if (stall_discard) begin
      stall_armed_r <= 1'b0;
    end
  end

  assign cut_legal = (!i_link_reset || i_link_cut) &&
      (!i_link_cut || i_link_reset || i_link_failed) &&
      (!stall_discard || stall_armed_r);

`ifdef FORMAL
  // Proofs start in reset
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  // Under TNB_FORMAL_ONE_FAILURE a link failure lasts one cycle. tnb_cont can report a link down
  // and a hot reset of one side in consecutive cycles, so the other task leaves this out.
  logic link_failed_r;

  always_ff @(posedge i_clk) begin
    link_failed_r <= i_rst_n && i_link_failed;
  end

  always_comb begin
    if (first_cycle_r) begin
      u_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n) begin
`ifdef TNB_FORMAL_ONE_FAILURE
      u_one_failure : assume (!(i_link_failed && link_failed_r));
`endif
      u_grant_legal : assume (grant_legal);
      u_signature_new : assume (signature_new);
      u_cut_legal : assume (cut_legal);
      u_fifo_ready : assume (fifo_ready);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_header_known : assert (header_known);
      p_header_last : assert (header_last);
      p_payload_last : assert (payload_last);
      p_payload_owned : assert (payload_owned);
      p_pops_owed : assert (pops_owed);
      p_queue_room : assert (queue_room);
      p_waits_when_queued : assert (waits_when_queued);
      p_no_grant_after_data : assert (no_grant_after_data);
      p_withdrawn_alone : assert (withdrawn_alone);
      c_split_payload :
      cover (payload_beat && i_tx_tlast && (kind_r == KIND_FORWARDED) && (next_r != '0));
    end
  end
`else
  a_tx_grant_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_legal && cut_legal);

  a_tx_fifo_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_ready);

  a_tx_header_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_known);

  a_tx_header_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_last);

  a_tx_payload_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) payload_last);

  a_tx_payload_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) payload_owned);

  a_tx_pops_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pops_owed);

  a_tx_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_room);

  a_tx_waits_when_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waits_when_queued);

  a_tx_no_grant_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_grant_after_data);

  a_tx_withdrawn_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) withdrawn_alone);

  a_tx_ledger_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ledger_settled);
`endif

endmodule

bind tnb_egr_tx tnb_egr_tx_props #(
    .SOURCES      (SOURCES),
    .SRC_FORWARDED(SRC_FORWARDED),
    .SOURCE_FIFO  (SOURCE_FIFO),
    .REFUNDS      (REFUNDS)
) u_egr_tx_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_tx_tdata      (o_tx_tdata),
    .i_tx_tlast      (o_tx_tlast),
    .i_tx_tvalid     (o_tx_tvalid),
    .i_tx_tready     (i_tx_tready),
    .i_decide        (o_decide),
    .i_grant         (i_grant),
    .i_stage_hdr     (i_stage_hdr),
    .i_stage_beats   (i_stage_beats),
    .i_stage_data    (i_stage_data),
    .i_pld_valid     (i_pld_valid),
    .i_pld_data      (i_pld_data),
    .i_pld_pop       (o_pld_pop),
    .i_pld_withdrawn (chosen_dropped && (sel_source_r == SOURCE_W'(SRC_POSTED)) ? sel_beats_r : '0),
    .i_fcpl_pld_valid(i_fcpl_pld_valid),
    .i_fcpl_pld_data (i_fcpl_pld_data),
    .i_fcpl_pld_pop  (o_fcpl_pld_pop),
    .i_link_reset    (i_link_reset),
    .i_link_cut      (i_link_cut),
    .i_link_failed   (i_link_failed),
    .i_waiting       (o_waiting),
    .i_refund_valid  (o_refund_valid),
    .i_refund_dw     (o_refund_dw)
);
