// TX side of the egress: the chosen TLP, the TLP whose payload is loading and the TX register slice.
module tnb_egr_tx
  import tnb_pkg::*;
#(
    parameter int SOURCES = 6,
    parameter int SRC_POSTED = 0,
    parameter int SRC_READ = 1,
    parameter int SRC_FORWARDED = 3,
    parameter logic [SOURCES-1:0] SOURCE_FIFO = '0,  // payload read from a FIFO
    parameter logic [SOURCES-1:0] WINDOW = '0,  // traffic that crosses the bridge
    localparam int SOURCE_W = $clog2(SOURCES),
    localparam int INLINE_W = 64,
    localparam int REFUNDS = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic o_tx_tlast,
    output logic o_tx_tvalid,
    input logic i_tx_tready,
    output logic o_decide,  // a grant is taken this cycle
    input logic [SOURCES-1:0] i_grant,
    input tlp_hdr_t i_stage_hdr[SOURCES],
    input logic [SOURCES-1:0] i_stage_4dw,
    input logic [BEATS_W-1:0] i_stage_beats[SOURCES],
    input logic [BEAT_DW-1:0] i_stage_last_dw[SOURCES],
    input logic [INLINE_W-1:0] i_stage_data[SOURCES],
    input logic i_posted_retire,  // posted head is an only or second part
    input logic [TAG_W-1:0] i_tag,
    input logic i_pld_valid,
    input logic [DATA_W-1:0] i_pld_data,
    output logic o_pld_pop,
    input logic i_fcpl_pld_valid,
    input logic [DATA_W-1:0] i_fcpl_pld_data,
    output logic o_fcpl_pld_pop,
    input logic i_link_reset,
    input logic i_link_cut,  // cut the TLP on the port now
    input logic i_link_failed,  // event, this side failed by link or stall
    output logic o_chosen_dropped,  // the chosen TLP is dropped by this event
    output logic [SOURCE_W-1:0] o_chosen_source,
    output logic o_started,
    output logic [SOURCE_W-1:0] o_started_source,
    output logic o_started_retire,
    output logic o_cut_retire,
    output logic o_discard_retire,
    output logic o_posted_free,  // no chosen write owes FIFO beats
    output logic o_posted_started,  // every chosen write has started
    output logic [P_PLD_PTR_W:0] o_posted_owed,  // posted FIFO beats still to pop
    output logic o_forwarded_free,
    output logic o_waiting,  // a TLP is chosen or its header waits
    output logic o_window_busy,
    // granted TLPs dropped last cycle before their header was taken
    output logic [REFUNDS-1:0] o_refund_valid,
    output logic [REFUNDS-1:0][SOURCE_W-1:0] o_refund_source,
    output logic [REFUNDS-1:0][LENGTH_W-1:0] o_refund_dw
);

  localparam logic [KEEP_W-1:0] KEEP_HDR_3DW = KEEP_W'(16'h0FFF);
  localparam logic [KEEP_W-1:0] KEEP_HDR_4DW = KEEP_W'(16'hFFFF);

  function automatic logic [KEEP_W-1:0] dw_keep(input logic [BEAT_DW-1:0] dw_mask);
    logic [KEEP_W-1:0] keep;
    for (int d = 0; d < BEAT_DW; d++) begin
      keep[4*d+:4] = {4{dw_mask[d]}};
    end
    return keep;
  endfunction

  // REGISTERS
  // sel holds the TLP chosen next and act the TLP whose payload beats are being loaded. The TX
  // register slice has two entries, out on the port and skid behind it. An inline TLP waits for
  // no FIFO, because its payload rides along or because it has none.
  logic                    sel_valid_r;
  logic                    sel_valid_nxt;
  tlp_hdr_t                sel_hdr_r;
  tlp_hdr_t                sel_hdr_nxt;
  logic                    sel_4dw_r;
  logic                    sel_4dw_nxt;
  logic     [ BEATS_W-1:0] sel_beats_r;
  logic     [ BEATS_W-1:0] sel_beats_nxt;
  logic     [ BEAT_DW-1:0] sel_last_dw_r;
  logic     [ BEAT_DW-1:0] sel_last_dw_nxt;
  logic                    sel_inline_r;
  logic                    sel_inline_nxt;
  logic                    sel_fcpl_r;  // payload from the forwarded completion FIFO
  logic                    sel_fcpl_nxt;
  logic     [SOURCE_W-1:0] sel_source_r;
  logic     [SOURCE_W-1:0] sel_source_nxt;
  logic                    sel_retire_r;
  logic                    sel_retire_nxt;
  logic     [INLINE_W-1:0] sel_data_r;
  logic     [INLINE_W-1:0] sel_data_nxt;
  logic                    sel_discard_r;  // chosen before a link failure, never sent
  logic                    sel_discard_nxt;

  logic                    act_valid_r;
  logic                    act_valid_nxt;
  logic     [ BEATS_W-1:0] act_left_r;  // payload beats still to load
  logic     [ BEATS_W-1:0] act_left_nxt;
  logic                    act_inline_r;
  logic                    act_inline_nxt;
  logic                    act_fcpl_r;
  logic                    act_fcpl_nxt;
  logic     [ BEAT_DW-1:0] act_last_dw_r;
  logic     [ BEAT_DW-1:0] act_last_dw_nxt;
  logic     [INLINE_W-1:0] act_data_r;
  logic     [INLINE_W-1:0] act_data_nxt;
  logic                    act_discard_r;  // beats popped and thrown away
  logic                    act_discard_nxt;

  logic                    out_valid_r;
  logic                    out_valid_nxt;
  logic     [  DATA_W-1:0] out_data_r;
  logic     [  DATA_W-1:0] out_data_nxt;
  logic     [  KEEP_W-1:0] out_keep_r;
  logic     [  KEEP_W-1:0] out_keep_nxt;
  logic                    out_last_r;
  logic                    out_last_nxt;
  logic                    out_header_r;  // header beat, whose start is reported to its source
  logic                    out_header_nxt;
  logic     [SOURCE_W-1:0] out_source_r;
  logic     [SOURCE_W-1:0] out_source_nxt;
  logic                    out_retire_r;
  logic                    out_retire_nxt;

  logic                    skid_valid_r;
  logic                    skid_valid_nxt;
  logic     [  DATA_W-1:0] skid_data_r;
  logic     [  KEEP_W-1:0] skid_keep_r;
  logic                    skid_last_r;
  logic                    skid_header_r;
  logic                    skid_header_nxt;
  logic     [SOURCE_W-1:0] skid_source_r;
  logic                    skid_retire_r;

  // BEAT LOAD
  // A beat is pushed into the slice while its skid entry is empty, which keeps one beat per cycle
  // on a port that takes every beat. TX ready only moves the slice.
  logic                    room;
  logic                    push;
  logic     [  DATA_W-1:0] push_data;
  logic     [  KEEP_W-1:0] push_keep;
  logic                    push_last;
  logic                    push_header;
  logic                    tx_valid;
  logic                    tx_take;
  logic                    out_free;
  logic                    act_ready;
  logic                    sel_ready;
  logic                    payload_step;
  logic                    payload_load;
  logic                    header_load;
  logic                    discard_move;
  logic                    posted_discard;
  logic                    sel_free;
  logic                    rest_done;
  logic                    decide;
  logic                    chosen_dropped;

  assign room = !skid_valid_r;
  assign act_ready = act_inline_r || (act_fcpl_r ? i_fcpl_pld_valid : i_pld_valid);
  assign sel_ready = sel_inline_r || (sel_fcpl_r ? i_fcpl_pld_valid : i_pld_valid);
  assign payload_step = act_valid_r && act_ready && (room || act_discard_r);
  assign payload_load = payload_step && !act_discard_r;
  assign header_load = room && !act_valid_r && sel_valid_r && sel_ready && !sel_discard_r &&
      !i_link_cut;
  assign discard_move = !act_valid_r && sel_valid_r && sel_discard_r &&
      (sel_source_r != SOURCE_W'(SRC_POSTED));

  // A chosen TLP whose header enters the slice in the event cycle is sent with the one on the port.
  // One discarded by an earlier event is not marked again, because it may be moving out this cycle.
  assign chosen_dropped = i_link_failed && sel_valid_r && !sel_discard_r && !header_load;

  // The next TLP is decided once nothing is left to load of the current one after this cycle,
  // which is while its second-to-last beat is pushed, or every cycle for one-beat TLPs.
  assign sel_free = !sel_valid_r || header_load;
  assign rest_done = header_load ? (sel_beats_r == '0) :
                     payload_load ? (act_left_r == BEATS_W'(1)) : !act_valid_r;
  assign decide = sel_free && rest_done;

  // SELECTED TLP
  // The ready tag goes into a read header here, in the cycle the tag tracker records the issue.
  always_comb begin
    sel_valid_nxt   = sel_valid_r;
    sel_hdr_nxt     = sel_hdr_r;
    sel_4dw_nxt     = sel_4dw_r;
    sel_beats_nxt   = sel_beats_r;
    sel_last_dw_nxt = sel_last_dw_r;
    sel_inline_nxt  = sel_inline_r;
    sel_fcpl_nxt    = sel_fcpl_r;
    sel_source_nxt  = sel_source_r;
    sel_retire_nxt  = sel_retire_r;
    sel_data_nxt    = sel_data_r;
    sel_discard_nxt = sel_discard_r;

    if (header_load || discard_move || posted_discard) begin
      sel_valid_nxt   = 1'b0;
      sel_discard_nxt = 1'b0;
    end

    if (chosen_dropped) begin
      sel_discard_nxt = 1'b1;
    end

    for (int s = 0; s < SOURCES; s++) begin
      if (i_grant[s]) begin
        sel_valid_nxt   = 1'b1;
        sel_hdr_nxt     = i_stage_hdr[s];
        sel_4dw_nxt     = i_stage_4dw[s];
        sel_beats_nxt   = i_stage_beats[s];
        sel_last_dw_nxt = i_stage_last_dw[s];
        sel_inline_nxt  = !SOURCE_FIFO[s] || (i_stage_beats[s] == '0);
        sel_fcpl_nxt    = (s == SRC_FORWARDED);
        sel_source_nxt  = SOURCE_W'(s);
        sel_retire_nxt  = (s == SRC_POSTED) && i_posted_retire;
        sel_data_nxt    = i_stage_data[s];
      end
    end

    if (i_grant[SRC_READ]) begin
      sel_hdr_nxt[1][15:8] = 8'(i_tag);
    end
  end

  // ACTIVE TLP
  always_comb begin
    act_valid_nxt   = act_valid_r;
    act_left_nxt    = act_left_r;
    act_inline_nxt  = act_inline_r;
    act_fcpl_nxt    = act_fcpl_r;
    act_last_dw_nxt = act_last_dw_r;
    act_data_nxt    = act_data_r;
    act_discard_nxt = act_discard_r;

    if (payload_step) begin
      act_left_nxt  = act_left_r - 1'b1;
      act_valid_nxt = (act_left_r != BEATS_W'(1));
    end

    if (discard_move) begin
      act_valid_nxt   = (sel_beats_r != '0);
      act_left_nxt    = sel_beats_r;
      act_inline_nxt  = sel_inline_r;
      act_fcpl_nxt    = sel_fcpl_r;
      act_discard_nxt = 1'b1;
    end

    if (header_load) begin
      act_valid_nxt   = (sel_beats_r != '0);
      act_left_nxt    = sel_beats_r;
      act_inline_nxt  = sel_inline_r;
      act_fcpl_nxt    = sel_fcpl_r;
      act_last_dw_nxt = sel_last_dw_r;
      act_data_nxt    = sel_data_r;
      act_discard_nxt = 1'b0;
    end

    // A link failure cuts the TLP on the port and throws away the rest of its payload
    if (i_link_cut) begin
      act_discard_nxt = 1'b1;
    end

    if (!act_valid_nxt) begin
      act_discard_nxt = 1'b0;
    end
  end

  // PUSHED BEAT
  assign push = payload_load || header_load;

  always_comb begin
    if (payload_load) begin
      push_data   = act_inline_r ? DATA_W'(act_data_r) : act_fcpl_r ? i_fcpl_pld_data : i_pld_data;
      push_keep   = (act_left_r == BEATS_W'(1)) ? dw_keep(act_last_dw_r) : '1;
      push_last   = (act_left_r == BEATS_W'(1));
      push_header = 1'b0;
    end else begin
      push_data   = DATA_W'(sel_hdr_r);
      push_keep   = sel_4dw_r ? KEEP_HDR_4DW : KEEP_HDR_3DW;
      push_last   = (sel_beats_r == '0);
      push_header = 1'b1;
    end
  end

  // TX REGISTER SLICE
  // The out entry takes the skid beat, or else the pushed one, whenever the port takes its beat
  // or it is empty. The skid entry holds a pushed beat only while out keeps its own.
  assign tx_valid = out_valid_r && !i_link_reset;
  assign tx_take  = tx_valid && i_tx_tready;
  assign out_free = !out_valid_r || tx_take;

  always_comb begin
    out_valid_nxt   = out_valid_r;
    out_data_nxt    = out_data_r;
    out_keep_nxt    = out_keep_r;
    out_last_nxt    = out_last_r;
    out_header_nxt  = out_header_r;
    out_source_nxt  = out_source_r;
    out_retire_nxt  = out_retire_r;
    skid_valid_nxt  = skid_valid_r;
    skid_header_nxt = skid_header_r;

    if (out_free) begin
      out_valid_nxt  = skid_valid_r || push;
      out_data_nxt   = skid_valid_r ? skid_data_r : push_data;
      out_keep_nxt   = skid_valid_r ? skid_keep_r : push_keep;
      out_last_nxt   = skid_valid_r ? skid_last_r : push_last;
      out_header_nxt = skid_valid_r ? skid_header_r : push && push_header;
      out_source_nxt = skid_valid_r ? skid_source_r : sel_source_r;
      out_retire_nxt = skid_valid_r ? skid_retire_r : sel_retire_r;
      skid_valid_nxt = 1'b0;
    end else if (push) begin
      skid_valid_nxt = 1'b1;
    end

    if (push) begin
      skid_header_nxt = push_header;
    end

    if (i_link_cut) begin
      out_valid_nxt   = 1'b0;
      out_header_nxt  = 1'b0;
      skid_valid_nxt  = 1'b0;
      skid_header_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_beats_r <= '0;
      sel_inline_r <= 1'b0;
      sel_fcpl_r <= 1'b0;
      act_valid_r <= 1'b0;
      act_left_r <= '0;
      act_inline_r <= 1'b0;
      act_fcpl_r <= 1'b0;
      act_discard_r <= 1'b0;
      sel_discard_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_last_r <= 1'b0;
      out_header_r <= 1'b0;
      out_source_r <= '0;
      out_retire_r <= 1'b0;
      skid_valid_r <= 1'b0;
      skid_header_r <= 1'b0;
    end else begin
      sel_valid_r <= sel_valid_nxt;
      sel_beats_r <= sel_beats_nxt;
      sel_inline_r <= sel_inline_nxt;
      sel_fcpl_r <= sel_fcpl_nxt;
      act_valid_r <= act_valid_nxt;
      act_left_r <= act_left_nxt;
      act_inline_r <= act_inline_nxt;
      act_fcpl_r <= act_fcpl_nxt;
      act_discard_r <= act_discard_nxt;
      sel_discard_r <= sel_discard_nxt;
      out_valid_r <= out_valid_nxt;
      out_last_r <= out_last_nxt;
      out_header_r <= out_header_nxt;
      out_source_r <= out_source_nxt;
      out_retire_r <= out_retire_nxt;
      skid_valid_r <= skid_valid_nxt;
      skid_header_r <= skid_header_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_hdr_r     <= sel_hdr_nxt;
    sel_4dw_r     <= sel_4dw_nxt;
    sel_last_dw_r <= sel_last_dw_nxt;
    sel_source_r  <= sel_source_nxt;
    sel_retire_r  <= sel_retire_nxt;
    sel_data_r    <= sel_data_nxt;
    act_last_dw_r <= act_last_dw_nxt;
    act_data_r    <= act_data_nxt;
    out_data_r    <= out_data_nxt;
    out_keep_r    <= out_keep_nxt;
  end

  // The skid entry is loaded on every push and read only while skid_valid_r is set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_last_r   <= 1'b0;
      skid_source_r <= '0;
      skid_retire_r <= 1'b0;
    end else if (push) begin
      skid_last_r   <= push_last;
      skid_source_r <= sel_source_r;
      skid_retire_r <= sel_retire_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      skid_data_r <= push_data;
      skid_keep_r <= push_keep;
    end
  end

  // STARTED HEADERS
  // A TLP starts when the port takes its header beat. Nothing leaves while the link is down or in
  // hot reset. A posted write whose header is cut in the slice or whose chosen TLP is discarded
  // has not started, so it retires as a drop. The slice never holds two posted headers, because
  // every posted write has a payload beat behind its header.
  logic started;
  logic out_posted_header;
  logic skid_posted_header;
  logic out_cut_retire;
  logic skid_cut_retire;
  logic cut_retire;

  assign started = tx_take && out_header_r;
  assign out_posted_header = out_valid_r && out_header_r && (out_source_r == SOURCE_W'(SRC_POSTED));
  assign skid_posted_header = skid_valid_r && skid_header_r &&
      (skid_source_r == SOURCE_W'(SRC_POSTED));
  assign out_cut_retire = out_posted_header && !started && out_retire_r;
  assign skid_cut_retire = skid_posted_header && skid_retire_r;
  assign o_started = started;
  assign o_chosen_dropped = chosen_dropped;
  assign o_chosen_source = sel_source_r;
  assign o_started_source = out_source_r;
  assign o_started_retire = started && (out_source_r == SOURCE_W'(SRC_POSTED)) && out_retire_r;
  assign cut_retire = i_link_cut && (out_cut_retire || skid_cut_retire);
  assign o_cut_retire = cut_retire;
  assign o_discard_retire = posted_discard && sel_retire_r;

  // CREDIT REFUNDS
  // The credits of a granted TLP are given back when it is dropped before the port takes its
  // header. That is a header the cut clears from the slice or a chosen TLP discarded after a
  // failure. A TLP cut after its header was taken stays charged, because the link partner counts
  // it as received. The refund is registered to keep TX ready off the counter adders.
  localparam int REFUND_OUT = 0;
  localparam int REFUND_SKID = 1;
  localparam int REFUND_CHOSEN = 2;

  function automatic logic [LENGTH_W-1:0] payload_dw(input logic [2:0] fmt,
                                                     input logic [LENGTH_W-1:0] length);
    return fmt_has_data(fmt) ? length : '0;
  endfunction

  logic [REFUNDS-1:0]               refund_valid_r;
  logic [REFUNDS-1:0]               refund_valid_nxt;
  logic [REFUNDS-1:0][SOURCE_W-1:0] refund_source_r;
  logic [REFUNDS-1:0][SOURCE_W-1:0] refund_source_nxt;
  logic [REFUNDS-1:0][LENGTH_W-1:0] refund_dw_r;
  logic [REFUNDS-1:0][LENGTH_W-1:0] refund_dw_nxt;

  always_comb begin
    refund_valid_nxt[REFUND_OUT]     = i_link_cut && out_valid_r && out_header_r && !started;
    refund_source_nxt[REFUND_OUT]    = out_source_r;
    refund_dw_nxt[REFUND_OUT]        = payload_dw(out_data_r[31:29], out_data_r[LENGTH_W-1:0]);
    refund_valid_nxt[REFUND_SKID]    = i_link_cut && skid_valid_r && skid_header_r;
    refund_source_nxt[REFUND_SKID]   = skid_source_r;
    refund_dw_nxt[REFUND_SKID]       = payload_dw(skid_data_r[31:29], skid_data_r[LENGTH_W-1:0]);
    refund_valid_nxt[REFUND_CHOSEN]  = discard_move || posted_discard;
    refund_source_nxt[REFUND_CHOSEN] = sel_source_r;
    refund_dw_nxt[REFUND_CHOSEN]     = payload_dw(sel_hdr_r[0][31:29], sel_hdr_r[0][LENGTH_W-1:0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refund_valid_r  <= '0;
      refund_source_r <= '0;
      refund_dw_r     <= '0;
    end else begin
      refund_valid_r  <= refund_valid_nxt;
      refund_source_r <= refund_source_nxt;
      refund_dw_r     <= refund_dw_nxt;
    end
  end

  assign o_refund_valid = refund_valid_r;
  assign o_refund_source = refund_source_r;
  assign o_refund_dw = refund_dw_r;

  // PAYLOAD OWNERSHIP
  // Beats of markers and of dropped completions are popped only once the TLPs chosen before them
  // hold no FIFO beat. While this side is live, a dropped write or a marker also waits until every
  // chosen write has started, because it retires and writes are retired in order. The payload of
  // a write can be in the slice while its header still waits there.
  assign o_posted_started = !(sel_valid_r && (sel_source_r == SOURCE_W'(SRC_POSTED))) &&
      !out_posted_header && !skid_posted_header;
  assign o_posted_free = o_posted_started && !(act_valid_r && !act_inline_r && !act_fcpl_r);
  assign o_forwarded_free = !(sel_valid_r && sel_fcpl_r && !sel_inline_r) &&
      !(act_valid_r && !act_inline_r && act_fcpl_r);

  // A chosen write discarded by an event leaves its beats to the trim of the posted FIFO, so it
  // leaves without waiting for the TLPs in the slice. Only a failed side discards, and the order
  // of its retires no longer matters then. It waits a cycle while a cut drops a write header,
  // because one drop is counted per cycle.
  localparam int OWED_W = P_PLD_PTR_W + 1;

  logic [BEATS_W-1:0] act_posted_beats;
  logic [BEATS_W-1:0] sel_posted_beats;

  assign posted_discard = sel_valid_r && sel_discard_r && (sel_source_r == SOURCE_W'(SRC_POSTED)) &&
      !cut_retire;
  assign act_posted_beats = (act_valid_r && !act_inline_r && !act_fcpl_r) ? act_left_r : '0;
  assign sel_posted_beats = (sel_valid_r && (sel_source_r == SOURCE_W'(SRC_POSTED)) &&
                             !sel_discard_r) ? sel_beats_r : '0;
  assign o_posted_owed = OWED_W'(act_posted_beats) + OWED_W'(sel_posted_beats);

  // OUTPUTS
  assign o_pld_pop = payload_step && !act_inline_r && !act_fcpl_r;
  assign o_fcpl_pld_pop = payload_step && !act_inline_r && act_fcpl_r;
  assign o_decide = decide;
  assign o_waiting = sel_valid_r || (out_valid_r && out_header_r) ||
      (skid_valid_r && skid_header_r);
  assign o_window_busy = (sel_valid_r && WINDOW[sel_source_r]) ||
      (out_valid_r && out_header_r && WINDOW[out_source_r]) ||
      (skid_valid_r && skid_header_r && WINDOW[skid_source_r]) || (act_valid_r && act_discard_r);

  assign o_tx_tdata = out_data_r;
  assign o_tx_tkeep = out_keep_r;
  assign o_tx_tlast = out_last_r;
  assign o_tx_tvalid = tx_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Beat count of the TLP on the port, rebuilt from its own header
  localparam int SVA_BEATS_W = $clog2(MAX_PAYLOAD_BEATS + 2);

  logic                       sva_in_tlp_r;
  logic     [SVA_BEATS_W-1:0] sva_left_r;
  logic     [SVA_BEATS_W-1:0] sva_payload_beats;
  logic     [SVA_BEATS_W-1:0] sva_header_beats;
  logic                       sva_has_data;
  logic                       sva_long_header;
  logic                       sva_last_expected;
  tlp_dw0_t                   sva_dw0;
  logic                       unused_sva_dw0;

  assign sva_dw0 = tlp_dw0_t'(o_tx_tdata[31:0]);
  assign unused_sva_dw0 = ^sva_dw0[28:10];
  assign sva_has_data = fmt_has_data(sva_dw0.fmt);
  assign sva_long_header = fmt_is_4dw(sva_dw0.fmt);
  assign sva_payload_beats = SVA_BEATS_W'(length_beats(sva_dw0.length));
  assign sva_header_beats = sva_has_data ? sva_payload_beats + SVA_BEATS_W'(1) : SVA_BEATS_W'(1);
  assign sva_last_expected = sva_in_tlp_r ? (sva_left_r == SVA_BEATS_W'(1)) :
                                            (sva_header_beats == SVA_BEATS_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_cut) begin
      sva_in_tlp_r <= 1'b0;
      sva_left_r   <= '0;
    end else if (o_tx_tvalid && i_tx_tready) begin
      sva_in_tlp_r <= !o_tx_tlast;
      sva_left_r   <= (sva_in_tlp_r ? sva_left_r : sva_header_beats) - SVA_BEATS_W'(1);
    end
  end

  // Only a link failure withdraws a beat or cuts a TLP
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready && !i_link_cut |=> i_link_reset || (o_tx_tvalid && $stable(
      {o_tx_tdata, o_tx_tkeep, o_tx_tlast}
  )));

  a_tlp_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && i_tx_tready && !o_tx_tlast && !i_link_cut |=> o_tx_tvalid || i_link_reset);

  a_tlast_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid |-> o_tx_tlast == sva_last_expected);

  a_header_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !sva_in_tlp_r |->
      o_tx_tkeep == (sva_long_header ? KEEP_HDR_4DW : KEEP_HDR_3DW));

  a_started_on_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid |-> out_header_r == !sva_in_tlp_r);

  // Both FIFOs store a TLP whole before its header is visible, so a payload beat never waits
  a_payload_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room && act_valid_r && !act_inline_r |-> act_ready);

  a_act_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_valid_r == (act_left_r != '0));

  a_nothing_sent_in_link_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_reset |-> !o_tx_tvalid && !header_load);

  a_cut_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_cut |=> !out_valid_r && !skid_valid_r);

  // Register slice
  a_skid_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !skid_valid_r);

  a_empty_port_loads_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !out_valid_r && !i_link_cut |=> out_valid_r && !skid_valid_r);

  a_one_posted_header_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_cut_retire && skid_cut_retire));

  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cut_retire && o_discard_retire));

  a_posted_discard_keeps_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      posted_discard |-> !discard_move && !header_load);

  a_discard_after_link_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sel_discard_r && sel_discard_nxt |-> i_link_failed);

  a_tag_in_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant[SRC_READ] |=> sel_hdr_r[1][15:8] == 8'($past(
      i_tag
  )));

  a_sel_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant != '0 |-> sel_free);

  a_no_refund_with_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refund_valid_nxt != '0 |-> i_grant == '0);

  a_one_source_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));

  a_grant_when_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant != '0 |-> decide);
`endif

endmodule
