// Doorbells, scratchpads, MSI-X table and PBA of one side, and the MSI-X writes toward its host.
module tnb_msg
  import tnb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_func_reset,
    input  cfg_state_t                 i_cfg_state,
    input  logic       [          1:0] i_reg_write_en,  // per DW of the access
    input  logic       [BAR0_DW_W-1:0] i_reg_dw,
    input  logic       [         63:0] i_reg_wdata,
    input  logic       [BAR0_DW_W-1:0] i_reg_read_dw,   // index of a request arriving now
    output logic       [         63:0] o_reg_rdata,     // its two DWs, one cycle later
    input  logic                       i_marker_valid,  // peer write at the head of the egress
    input  logic       [BAR0_DW_W-1:0] i_marker_dw,
    input  logic       [          1:0] i_marker_dw_en,
    input  logic       [         63:0] i_marker_data,
    output logic                       o_msix_valid,
    output loc_tlp_t                   o_msix_tlp,
    input  logic                       i_msix_pop,      // taken into the egress stage
    input  logic                       i_msix_started,  // its header taken by TX
    input  logic                       i_irq            // raise EVENT_VECTOR
);

  // REGISTER OFFSETS
  localparam logic [BAR0_DW_W-1:0] DB_STATUS = BAR0_MSG_DW + 12'h000;
  localparam logic [BAR0_DW_W-1:0] DB_MASK = BAR0_MSG_DW + 12'h001;
  localparam logic [BAR0_DW_W-1:0] EVENT_VECTOR = BAR0_MSG_DW + 12'h005;
  localparam logic [BAR0_DW_W-1:0] SPAD = BAR0_MSG_DW + 12'h010;
  localparam logic [BAR0_DW_W-1:0] PBA = BAR0_PBA_DW;

  // MSI-X TABLE LAYOUT
  localparam int ENTRY_DW_W = 2;  // four DWs per entry
  localparam int TABLE_DW_W = VECTOR_W + ENTRY_DW_W;
  localparam logic [ENTRY_DW_W-1:0] FIELD_ADDRESS_LOW = 2'd0;
  localparam logic [ENTRY_DW_W-1:0] FIELD_ADDRESS_HIGH = 2'd1;
  localparam logic [ENTRY_DW_W-1:0] FIELD_DATA = 2'd2;
  localparam logic [ENTRY_DW_W-1:0] FIELD_CONTROL = 2'd3;

  // REGISTER CONTENT
  localparam int ACCESS_DW = 2;
  localparam logic [VECTOR_W-1:0] EVENT_VECTOR_RESET = VECTOR_W'(VECTORS - 1);
  localparam int EGRESS_HELD = 8;  // popped MSI-X writes whose header has not started

  // ACCESS DWS
  logic [BAR0_DW_W-1:0] write_dw   [ACCESS_DW];
  logic [         31:0] write_word [ACCESS_DW];
  logic [BAR0_DW_W-1:0] marker_dw  [ACCESS_DW];
  logic [         31:0] marker_word[ACCESS_DW];
  logic [BAR0_DW_W-1:0] read_dw    [ACCESS_DW];
  logic [         31:0] read_word  [ACCESS_DW];

  assign write_dw[0]    = i_reg_dw;
  assign write_dw[1]    = i_reg_dw + 1'b1;
  assign write_word[0]  = i_reg_wdata[31:0];
  assign write_word[1]  = i_reg_wdata[63:32];
  assign marker_dw[0]   = i_marker_dw;
  assign marker_dw[1]   = i_marker_dw + 1'b1;
  assign marker_word[0] = i_marker_data[31:0];
  assign marker_word[1] = i_marker_data[63:32];
  assign read_dw[0]     = i_reg_read_dw;
  assign read_dw[1]     = i_reg_read_dw + 1'b1;

  // LOCAL WRITE DECODE
  // A local write to PEER_DB_SET or PEER_SPADn never reaches here as such, because rx turns it into
  // a marker, so those offsets are ignored on this port.
  logic                   db_clear_write;
  logic [  DOORBELLS-1:0] db_clear;
  logic                   mask_write;
  logic [           31:0] mask_word;
  logic                   event_write;
  logic [           31:0] event_word;
  logic [SCRATCHPADS-1:0] spad_write;
  logic [           31:0] spad_word      [SCRATCHPADS];
  logic [    VECTORS-1:0] entry_write    [          4];
  logic [           31:0] entry_word     [          4];
  logic [  ACCESS_DW-1:0] table_hit;

  always_comb begin
    db_clear_write = 1'b0;
    db_clear       = '0;
    mask_write     = 1'b0;
    mask_word      = '0;
    event_write    = 1'b0;
    event_word     = '0;
    spad_write     = '0;
    for (int s = 0; s < SCRATCHPADS; s++) begin
      spad_word[s] = '0;
    end
    for (int f = 0; f < 4; f++) begin
      entry_write[f] = '0;
      entry_word[f]  = '0;
    end
    for (int d = 0; d < ACCESS_DW; d++) begin
      table_hit[d] = (write_dw[d][BAR0_DW_W-1:TABLE_DW_W] == BAR0_MSIX_DW[BAR0_DW_W-1:TABLE_DW_W]);
      if (i_reg_write_en[d]) begin
        if (write_dw[d] == DB_STATUS) begin
          db_clear_write = 1'b1;
          db_clear       = write_word[d];
        end
        if (write_dw[d] == DB_MASK) begin
          mask_write = 1'b1;
          mask_word  = write_word[d];
        end
        if (write_dw[d] == EVENT_VECTOR) begin
          event_write = 1'b1;
          event_word  = write_word[d];
        end
        for (int s = 0; s < SCRATCHPADS; s++) begin
          if (write_dw[d] == SPAD + s[BAR0_DW_W-1:0]) begin
            spad_write[s] = 1'b1;
            spad_word[s]  = write_word[d];
          end
        end
        if (table_hit[d]) begin
          for (int f = 0; f < 4; f++) begin
            if (write_dw[d][ENTRY_DW_W-1:0] == f[ENTRY_DW_W-1:0]) begin
              entry_write[f][write_dw[d][TABLE_DW_W-1:ENTRY_DW_W]] = 1'b1;
              entry_word[f] = write_word[d];
            end
          end
        end
      end
    end
  end

  // MARKER DECODE
  logic [  DOORBELLS-1:0] peer_db_set;
  logic [SCRATCHPADS-1:0] peer_spad_write;
  logic [           31:0] peer_spad_word  [SCRATCHPADS];

  always_comb begin
    peer_db_set     = '0;
    peer_spad_write = '0;
    for (int s = 0; s < SCRATCHPADS; s++) begin
      peer_spad_word[s] = '0;
    end
    for (int d = 0; d < ACCESS_DW; d++) begin
      if (i_marker_valid && i_marker_dw_en[d]) begin
        if (marker_dw[d] == BAR0_PEER_DB_DW) begin
          peer_db_set = marker_word[d];
        end
        for (int s = 0; s < SCRATCHPADS; s++) begin
          if (marker_dw[d] == BAR0_PEER_SPAD_DW + s[BAR0_DW_W-1:0]) begin
            peer_spad_write[s] = 1'b1;
            peer_spad_word[s]  = marker_word[d];
          end
        end
      end
    end
  end

  // DOORBELLS AND EVENT VECTOR
  // The peer set is applied after the local clear, so a bit set and cleared in one cycle stays set.
  logic [DOORBELLS-1:0] db_status_r;
  logic [DOORBELLS-1:0] db_status_nxt;
  logic [DOORBELLS-1:0] db_mask_r;
  logic [DOORBELLS-1:0] db_mask_nxt;
  logic [ VECTOR_W-1:0] event_vector_r;
  logic [ VECTOR_W-1:0] event_vector_nxt;
  logic [  VECTORS-1:0] raise;

  always_comb begin
    db_status_nxt    = (db_status_r & ~(db_clear_write ? db_clear : '0)) | peer_db_set;
    db_mask_nxt      = mask_write ? mask_word : db_mask_r;
    event_vector_nxt = event_write ? event_word[VECTOR_W-1:0] : event_vector_r;
    raise            = peer_db_set & ~db_status_r & ~db_mask_r;
    if (i_irq) begin
      raise[event_vector_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_func_reset) begin
      db_status_r    <= '0;
      db_mask_r      <= '1;
      event_vector_r <= EVENT_VECTOR_RESET;
    end else begin
      db_status_r    <= db_status_nxt;
      db_mask_r      <= db_mask_nxt;
      event_vector_r <= event_vector_nxt;
    end
  end

  // SCRATCHPADS
  // The peer write is applied last, so it wins over a local write in the same cycle.
  logic [31:0] spad_r  [SCRATCHPADS];
  logic [31:0] spad_nxt[SCRATCHPADS];

  always_comb begin
    for (int s = 0; s < SCRATCHPADS; s++) begin
      spad_nxt[s] = spad_r[s];
      if (spad_write[s]) begin
        spad_nxt[s] = spad_word[s];
      end
      if (peer_spad_write[s]) begin
        spad_nxt[s] = peer_spad_word[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SCRATCHPADS; s++) begin
      if (!i_rst_n || i_func_reset) begin
        spad_r[s] <= '0;
      end else begin
        spad_r[s] <= spad_nxt[s];
      end
    end
  end

  // MSI-X TABLE
  logic [       31:2] address_low_r [VECTORS];
  logic [       31:0] address_high_r[VECTORS];
  logic [       31:0] data_r        [VECTORS];
  logic [VECTORS-1:0] vector_mask_r;

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VECTORS; v++) begin
      if (!i_rst_n || i_func_reset) begin
        address_low_r[v]  <= '0;
        address_high_r[v] <= '0;
        data_r[v]         <= '0;
        vector_mask_r[v]  <= 1'b1;
      end else begin
        if (entry_write[FIELD_ADDRESS_LOW][v]) begin
          address_low_r[v] <= entry_word[FIELD_ADDRESS_LOW][31:2];
        end
        if (entry_write[FIELD_ADDRESS_HIGH][v]) begin
          address_high_r[v] <= entry_word[FIELD_ADDRESS_HIGH];
        end
        if (entry_write[FIELD_DATA][v]) begin
          data_r[v] <= entry_word[FIELD_DATA];
        end
        if (entry_write[FIELD_CONTROL][v]) begin
          vector_mask_r[v] <= entry_word[FIELD_CONTROL][0];
        end
      end
    end
  end

  // VECTOR STATE
  // Every vector is in at most one place: raised (one cycle), queued, selected, shown, held in the
  // egress until its header starts, or pending in the PBA. A raise of a vector that is selected,
  // shown or held in the egress is absorbed, so it is sent once. A vector that may no longer be
  // sent leaves the queue, the select stage or the shown slot for the PBA, because a masked vector
  // must not be sent. One already popped into the egress is sent regardless.
  logic [VECTORS-1:0] raise_r;
  logic [VECTORS-1:0] queue_r;
  logic [VECTORS-1:0] queue_nxt;
  logic [VECTORS-1:0] pba_r;
  logic [VECTORS-1:0] pba_nxt;
  logic [VECTORS-1:0] sel_r;  // one-hot, zero when empty
  logic [VECTORS-1:0] sel_nxt;
  logic [VECTORS-1:0] out_r;  // one-hot, zero when empty
  logic [VECTORS-1:0] out_nxt;
  logic [VECTORS-1:0] egress_r;
  logic [VECTORS-1:0] egress_nxt;

  logic [VECTORS-1:0] sendable;
  logic [VECTORS-1:0] eligible;
  logic [VECTORS-1:0] pick;
  logic [VECTORS-1:0] started_vector;
  logic [VECTORS-1:0] busy;
  logic [VECTORS-1:0] wanting;
  logic [VECTORS-1:0] cancelled;
  logic               sel_valid;
  logic               sel_sendable;
  logic               sel_cancel;
  logic               sel_advance;
  logic               sel_load;
  logic               out_valid;
  logic               out_sendable;
  logic               out_cancel;
  logic               out_free;
  logic               popped;

  assign sendable = {VECTORS{i_cfg_state.msix_enable && !i_cfg_state.msix_mask}} & ~vector_mask_r;

  // Lowest queued vector that may be sent
  assign eligible = queue_r & sendable;
  assign pick = eligible & (~eligible + 1'b1);

  // Select and show
  assign popped = i_msix_pop;
  assign sel_valid = |sel_r;
  assign sel_sendable = |(sel_r & sendable);
  assign out_valid = |out_r;
  assign out_sendable = |(out_r & sendable);
  assign out_cancel = out_valid && !popped && !out_sendable;
  assign out_free = !out_valid || popped || out_cancel;
  assign sel_cancel = sel_valid && !sel_sendable;
  assign sel_advance = sel_valid && sel_sendable && out_free;
  assign sel_load = !sel_valid || sel_advance || sel_cancel;

  always_comb begin
    busy      = sel_r | out_r | (egress_r & ~started_vector);
    wanting   = queue_r | pba_r | (raise_r & ~busy);
    cancelled = (sel_cancel ? sel_r : '0) | (out_cancel ? out_r : '0);

    queue_nxt = wanting & sendable & ~(sel_load ? pick : '0);
    pba_nxt   = (wanting | cancelled) & ~sendable;
    sel_nxt   = sel_load ? pick : sel_r;

    if (sel_advance) begin
      out_nxt = sel_r;
    end else if (out_free) begin
      out_nxt = '0;
    end else begin
      out_nxt = out_r;
    end

    egress_nxt = (egress_r & ~started_vector) | (popped ? out_r : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_func_reset) begin
      raise_r  <= '0;
      queue_r  <= '0;
      pba_r    <= '0;
      sel_r    <= '0;
      out_r    <= '0;
      egress_r <= '0;
    end else begin
      raise_r  <= raise;
      queue_r  <= queue_nxt;
      pba_r    <= pba_nxt;
      sel_r    <= sel_nxt;
      out_r    <= out_nxt;
      egress_r <= egress_nxt;
    end
  end

  // EGRESS ORDER
  // The egress starts MSI-X writes in the order it popped them. A started pulse that finds the list
  // empty belongs to a write popped before a function reset, and is ignored.
  logic                             egress_held_valid;
  logic                             egress_held_full;
  logic [             VECTOR_W-1:0] egress_head;
  logic [             VECTOR_W-1:0] out_index;
  logic                             started_take;
  logic                             order_rst_n;
  logic [$clog2(EGRESS_HELD+1)-1:0] unused_held_count;
  logic [$clog2(EGRESS_HELD+1)-1:0] unused_held_free;

  always_comb begin
    out_index = '0;
    for (int v = 0; v < VECTORS; v++) begin
      if (out_r[v]) begin
        out_index = VECTOR_W'(v);
      end
    end
  end

  assign order_rst_n  = i_rst_n && !i_func_reset;
  assign started_take = i_msix_started && egress_held_valid;

  always_comb begin
    started_vector = '0;
    started_vector[egress_head] = started_take;
  end

  tnb_fifo #(
      .WIDTH(VECTOR_W),
      .DEPTH(EGRESS_HELD)
  ) u_egress_order (
      .i_clk  (i_clk),
      .i_rst_n(order_rst_n),
      .i_push (popped),
      .i_data (out_index),
      .i_pop  (started_take),
      .o_valid(egress_held_valid),
      .o_data (egress_head),
      .o_full (egress_held_full),
      .o_count(unused_held_count),
      .o_free (unused_held_free)
  );

  // MSI-X WRITE BUILD
  // The header is built from the table as the vector enters the shown slot.
  logic [31:2] build_address_low;
  logic [31:0] build_address_high;
  logic [31:0] build_data;
  loc_tlp_t    build_tlp;
  loc_tlp_t    out_tlp_r;
  tlp_dw0_t    build_dw0;
  tlp_req_dw1_t build_dw1;

  always_comb begin
    build_address_low  = '0;
    build_address_high = '0;
    build_data         = '0;
    for (int v = 0; v < VECTORS; v++) begin
      build_address_low |= sel_r[v] ? address_low_r[v] : '0;
      build_address_high |= sel_r[v] ? address_high_r[v] : '0;
      build_data |= sel_r[v] ? data_r[v] : '0;
    end

    build_dw0              = '0;
    build_dw0.fmt          = (build_address_high != '0) ? FMT_4DW_DATA : FMT_3DW_DATA;
    build_dw0.kind         = TYPE_MEM;
    build_dw0.length       = LENGTH_W'(1);

    build_dw1              = '0;
    build_dw1.requester_id = i_cfg_state.id;
    build_dw1.first_be     = 4'hF;

    build_tlp              = '0;
    build_tlp.hdr[0]       = build_dw0;
    build_tlp.hdr[1]       = build_dw1;
    if (build_address_high != '0) begin
      build_tlp.hdr[2] = build_address_high;
      build_tlp.hdr[3] = {build_address_low, 2'b00};
    end else begin
      build_tlp.hdr[2] = {build_address_low, 2'b00};
    end
    build_tlp.data[31:0] = build_data;
  end

  always_ff @(posedge i_clk) begin
    if (sel_advance) begin
      out_tlp_r <= build_tlp;
    end
  end

  assign o_msix_valid = out_valid && !egress_held_full;
  assign o_msix_tlp   = out_tlp_r;

  // READ DECODE
  // The DW index comes a cycle ahead of the read, so the decode is registered and the read
  // itself is a mux of the registers in the next cycle.
  localparam int SPAD_W = $clog2(SCRATCHPADS);

  // The decode takes the scratchpad and the vector from bits of the index
  if ((SCRATCHPADS != 2 ** SPAD_W) || (VECTORS != 2 ** VECTOR_W) || (SPAD[SPAD_W-1:0] != '0))
  begin : g_bad_read_decode
    $error("tnb_msg: scratchpads and vectors must be powers of two, scratchpads aligned");
  end

  typedef enum logic [2:0] {
    READ_NONE,
    READ_DB_STATUS,
    READ_DB_MASK,
    READ_EVENT_VECTOR,
    READ_PBA,
    READ_SPAD,
    READ_TABLE
  } read_region_e;

  read_region_e                  read_region_nxt[ACCESS_DW];
  read_region_e                  read_region_r  [ACCESS_DW];
  logic         [  VECTOR_W-1:0] read_index_r   [ACCESS_DW];  // scratchpad or vector
  logic         [ENTRY_DW_W-1:0] read_field_r   [ACCESS_DW];

  always_comb begin
    for (int d = 0; d < ACCESS_DW; d++) begin
      read_region_nxt[d] = READ_NONE;
      case (read_dw[d])
        DB_STATUS:    read_region_nxt[d] = READ_DB_STATUS;
        DB_MASK:      read_region_nxt[d] = READ_DB_MASK;
        EVENT_VECTOR: read_region_nxt[d] = READ_EVENT_VECTOR;
        PBA:          read_region_nxt[d] = READ_PBA;
        default: begin
        end
      endcase
      if (read_dw[d][BAR0_DW_W-1:SPAD_W] == SPAD[BAR0_DW_W-1:SPAD_W]) begin
        read_region_nxt[d] = READ_SPAD;
      end
      if (read_dw[d][BAR0_DW_W-1:TABLE_DW_W] == BAR0_MSIX_DW[BAR0_DW_W-1:TABLE_DW_W]) begin
        read_region_nxt[d] = READ_TABLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < ACCESS_DW; d++) begin
      if (!i_rst_n) begin
        read_region_r[d] <= READ_NONE;
      end else begin
        read_region_r[d] <= read_region_nxt[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < ACCESS_DW; d++) begin
      read_index_r[d] <= (read_region_nxt[d] == READ_SPAD) ?
          VECTOR_W'(read_dw[d][SPAD_W-1:0]) : read_dw[d][TABLE_DW_W-1:ENTRY_DW_W];
      read_field_r[d] <= read_dw[d][ENTRY_DW_W-1:0];
    end
  end

  // READS
  always_comb begin
    for (int d = 0; d < ACCESS_DW; d++) begin
      read_word[d] = '0;
      case (read_region_r[d])
        READ_DB_STATUS:    read_word[d] = db_status_r;
        READ_DB_MASK:      read_word[d] = db_mask_r;
        READ_EVENT_VECTOR: read_word[d][VECTOR_W-1:0] = event_vector_r;
        READ_PBA:          read_word[d] = pba_r;
        READ_SPAD:         read_word[d] = spad_r[read_index_r[d][SPAD_W-1:0]];
        READ_TABLE: begin
          case (read_field_r[d])
            FIELD_ADDRESS_LOW:  read_word[d] = {address_low_r[read_index_r[d]], 2'b00};
            FIELD_ADDRESS_HIGH: read_word[d] = address_high_r[read_index_r[d]];
            FIELD_DATA:         read_word[d] = data_r[read_index_r[d]];
            default:            read_word[d] = {31'd0, vector_mask_r[read_index_r[d]]};
          endcase
        end
        READ_NONE: begin
        end
        default: begin
        end
      endcase
    end
  end

  assign o_reg_rdata = {read_word[1], read_word[0]};

  // UNUSED INPUTS
  // Only the MSI-X controls and the ID of the configuration state are used, and the register bits
  // that are not stored are dropped
  (* maybe_unused *) logic unused_bits;

  assign unused_bits = ^{i_cfg_state.bar0_base, i_cfg_state.bar2_base, i_cfg_state.bar4_base,
                         i_cfg_state.mem_enable, i_cfg_state.master_enable, i_cfg_state.mps,
                         i_cfg_state.mrrs, i_cfg_state.ext_tag, i_cfg_state.ro_enable,
                         i_cfg_state.ns_enable, event_word[31:VECTOR_W],
                         entry_word[FIELD_ADDRESS_LOW][1:0], entry_word[FIELD_CONTROL][31:1],
                         unused_held_count, unused_held_free};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msix_pop |-> o_msix_valid);

  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sel_r));

  a_out_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(out_r));

  a_queued_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((queue_r | sel_r | out_r | egress_r) & pba_r) == '0);

  a_places_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (queue_r & (sel_r | out_r | egress_r)) == '0 && (sel_r & (out_r | egress_r)) == '0 &&
      (out_r & egress_r) == '0);

  a_pending_moves_when_sendable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pba_nxt & sendable) == '0);

  a_popped_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msix_pop |-> (out_r & egress_r) == '0);

  a_shown_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && !i_msix_pop && out_sendable && !i_func_reset |=> out_valid && $stable(
      out_tlp_r
  ));

  a_lowest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_load && pick != '0 |-> (eligible & (pick - 1'b1)) == '0);

  tlp_dw0_t     sva_dw0;
  tlp_req_dw1_t sva_dw1;

  assign sva_dw0 = tlp_dw0_t'(o_msix_tlp.hdr[0]);
  assign sva_dw1 = tlp_req_dw1_t'(o_msix_tlp.hdr[1]);

  (* maybe_unused *) logic unused_sva_bits;

  assign unused_sva_bits = ^sva_dw1.requester_id;

  a_msix_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_valid |-> sva_dw0.length == LENGTH_W'(1) && fmt_has_data(
      sva_dw0.fmt
  ) && sva_dw0.kind == TYPE_MEM && sva_dw1.tag == '0 && sva_dw1.first_be == 4'hF &&
      sva_dw1.last_be == 4'h0);

  a_msix_attributes_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_msix_valid |-> sva_dw0.tc == '0 && !sva_dw0.tag9 && !sva_dw0.tag8 && !sva_dw0.ido &&
      !sva_dw0.ln && !sva_dw0.th && !sva_dw0.td && !sva_dw0.ep && !sva_dw0.ro && !sva_dw0.ns &&
      sva_dw0.at == '0);

  a_peer_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_func_reset |=> ($past(
      peer_db_set
  ) & ~db_status_r) == '0);

  a_func_reset_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_func_reset |=> !o_msix_valid && queue_r == '0 && pba_r == '0 && sel_r == '0 &&
      egress_r == '0 && raise_r == '0 && db_status_r == '0 && db_mask_r == '1);
`endif

endmodule
