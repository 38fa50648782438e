// S1 classification of a received TLP against the configuration of its side.
module tnb_rx_decode
  import tnb_pkg::*;
#(
    parameter int SEG_SHIFT_W0 = 20,
    parameter int SEG_SHIFT_W1 = 36
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  tlp_hdr_t                   i_hdr,
    input  logic       [         63:0] i_address,
    input  logic                       i_length_error,  // beat count disagrees with Length
    input  cfg_state_t                 i_cfg_state,
    output logic                       o_malformed,
    output logic                       o_np_type,       // request type that expects a completion
    output logic                       o_posted_write,  // memory write
    output logic                       o_bar0,          // BAR0 access offered to xlat
    output logic                       o_peer,          // BAR0 write with a peer DW, a marker
    output logic                       o_window,        // window hit, routed after the lookup
    output logic                       o_completion,    // completion for the tag tracker
    output logic                       o_window_sel,
    output logic       [SEG_IDX_W-1:0] o_seg_index,
    output loc_op_e                    o_op,
    output cause_e                     o_cause,
    output logic                       o_non_posted,
    output logic                       o_abort,
    output logic       [          1:0] o_dw_valid,
    output logic       [          1:0] o_table_dw_en
);

  localparam int WIN0_SHIFT = SEG_SHIFT_W0 + SEG_IDX_W;  // log2 of the window size
  localparam int WIN1_SHIFT = SEG_SHIFT_W1 + SEG_IDX_W;
  localparam int LENGTH_FULL_W = LENGTH_W + 1;  // Length with 0 read as 1024
  localparam int MAX_TLP_DW = 1024;
  localparam int PAGE_DW_W = 10;  // DW offset inside a 4 KB page

  // HEADER FIELDS
  tlp_dw0_t dw0;
  tlp_req_dw1_t dw1;
  tlp_cfg_dw2_t cfg_dw2;
  logic [LENGTH_FULL_W-1:0] length_dw;
  logic [LENGTH_FULL_W-1:0] mps_dw;
  logic [LENGTH_FULL_W:0] page_end_dw;

  assign dw0 = i_hdr[0];
  assign dw1 = i_hdr[1];
  assign cfg_dw2 = i_hdr[2];
  assign length_dw = (dw0.length == '0) ? LENGTH_FULL_W'(MAX_TLP_DW) : {1'b0, dw0.length};
  assign mps_dw = LENGTH_FULL_W'(mps_bytes(i_cfg_state.mps) >> 2);
  assign page_end_dw = {2'b00, i_address[PAGE_DW_W+1:2]} + {1'b0, length_dw};

  // FORMAT AND TYPE
  logic has_data;
  logic is_4dw;
  logic is_prefix;
  logic fmt_reserved;
  logic kind_mem;
  logic kind_lock;
  logic kind_io;
  logic kind_cfg0;
  logic kind_cfg1;
  logic kind_cpl;
  logic kind_atomic;
  logic kind_msg;
  logic combo_valid;

  assign has_data = fmt_has_data(dw0.fmt);
  assign is_4dw = fmt_is_4dw(dw0.fmt);
  assign is_prefix = (dw0.fmt == FMT_PREFIX);
  assign fmt_reserved = dw0.fmt[2] && !is_prefix;

  assign kind_mem = (dw0.kind == TYPE_MEM);
  assign kind_lock = (dw0.kind == TYPE_MEM_LOCK);
  assign kind_io = (dw0.kind == TYPE_IO);
  assign kind_cfg0 = (dw0.kind == TYPE_CFG0);
  assign kind_cfg1 = (dw0.kind == TYPE_CFG1);
  assign kind_cpl = (dw0.kind == TYPE_CPL) || (dw0.kind == TYPE_CPL_LOCK);
  assign kind_atomic = (dw0.kind == TYPE_FETCH_ADD) || (dw0.kind == TYPE_SWAP) ||
      (dw0.kind == TYPE_CAS);
  assign kind_msg = (dw0.kind[4:3] == TYPE_MSG_HI);

  assign combo_valid = kind_mem || (kind_lock && !has_data) ||
      ((kind_io || kind_cfg0 || kind_cfg1 || kind_cpl) && !is_4dw) || (kind_atomic && has_data) ||
      (kind_msg && is_4dw);

  // MALFORMED CHECKS
  logic over_mps;
  logic crosses_page;
  logic be_invalid;
  logic cfg_invalid;
  logic has_be;
  logic is_memory;

  assign is_memory = kind_mem || kind_lock || kind_atomic;
  assign has_be = kind_mem || kind_lock || kind_io || kind_cfg0 || kind_cfg1;
  assign over_mps = has_data && (length_dw > mps_dw);
  assign crosses_page = (page_end_dw > (LENGTH_FULL_W + 1)'(MAX_TLP_DW));
  assign be_invalid = (length_dw == LENGTH_FULL_W'(1)) ? (dw1.last_be != '0) :
      ((dw1.first_be == '0) || (dw1.last_be == '0));
  assign cfg_invalid = (length_dw != LENGTH_FULL_W'(1)) || (dw1.last_be != '0);

  assign o_malformed = !is_prefix && (i_length_error || fmt_reserved || !combo_valid ||
      over_mps || (is_memory && crosses_page) || (has_be && be_invalid) ||
      ((kind_cfg0 || kind_cfg1) && cfg_invalid));

  // UNSUPPORTED TYPES
  logic unsupported;

  // AT is reserved outside memory requests and is ignored there
  assign unsupported = is_prefix || kind_io || kind_lock || kind_atomic || kind_cfg1 ||
      (kind_mem && (dw0.at != '0));
  // Only the defined non-posted types use a grant, so a reserved combination returns none
  assign o_np_type = !dw0.fmt[2] && combo_valid && ((kind_mem && !has_data) || kind_lock ||
      kind_io || kind_cfg0 || kind_cfg1 || kind_atomic);
  assign o_posted_write = kind_mem && has_data;

  // BAR MATCH
  logic bar0_hit;
  logic win0_hit;
  logic win1_hit;

  assign bar0_hit = (i_address[63:BAR0_SHIFT] == i_cfg_state.bar0_base);
  assign win0_hit = (i_address[63:WIN0_SHIFT] == i_cfg_state.bar2_base[63:WIN0_SHIFT]);
  assign win1_hit = (i_address[63:WIN1_SHIFT] == i_cfg_state.bar4_base[63:WIN1_SHIFT]);

  assign o_window_sel = !win0_hit;
  assign o_seg_index = win0_hit ? i_address[SEG_SHIFT_W0+:SEG_IDX_W] :
      i_address[SEG_SHIFT_W1+:SEG_IDX_W];

  // PEER REGISTERS
  // A BAR0 write that cfg would apply becomes a marker when any of its DWs is PEER_DB_SET
  // or a PEER_SPAD register, whatever its byte enables.
  function automatic logic is_peer_dw(input logic [BAR0_DW_W-1:0] dw);
    return (dw == BAR0_PEER_DB_DW) || (dw[BAR0_DW_W-1:4] == BAR0_PEER_SPAD_DW[BAR0_DW_W-1:4]);
  endfunction

  logic [BAR0_DW_W-1:0] first_dw;
  logic [BAR0_DW_W-1:0] second_dw;
  logic                 peer_hit;

  assign first_dw = i_address[BAR0_SHIFT-1:2];
  assign second_dw = first_dw + 1'b1;
  assign peer_hit = (o_dw_valid[0] && is_peer_dw(
      first_dw
  )) || (o_dw_valid[1] && is_peer_dw(
      second_dw
  ));

  // ROUTE
  always_comb begin
    o_op = LOC_REFUSE;
    o_cause = CAUSE_NONE;
    o_bar0 = 1'b0;
    o_peer = 1'b0;
    o_window = 1'b0;
    o_completion = 1'b0;
    o_abort = 1'b0;

    if (o_malformed) begin
      o_cause = CAUSE_MALFORMED;
    end else if (unsupported) begin
      o_cause = CAUSE_UNSUPPORTED;
    end else if (kind_cfg0) begin
      if (cfg_dw2.function_number != '0) begin
        o_cause = CAUSE_BAD_FUNCTION;
      end else if (has_data && dw0.ep) begin
        o_cause = CAUSE_POISONED;
      end else begin
        o_op = has_data ? LOC_CFG_WRITE : LOC_CFG_READ;
      end
    end else if (kind_cpl) begin
      o_completion = 1'b1;
    end else if (kind_msg) begin
      o_op = LOC_MESSAGE;
    end else if (!i_cfg_state.mem_enable) begin
      o_cause = CAUSE_MEM_DISABLED;
    end else if (bar0_hit) begin
      if (length_dw > LENGTH_FULL_W'(2)) begin
        o_cause = CAUSE_BAR0_LENGTH;
        o_abort = !has_data;
      end else if (has_data && dw0.ep) begin
        o_cause = CAUSE_POISONED;
      end else if (has_data && peer_hit) begin
        o_op   = LOC_BAR0_WRITE;
        o_peer = 1'b1;
      end else begin
        o_op   = has_data ? LOC_BAR0_WRITE : LOC_BAR0_READ;
        o_bar0 = 1'b1;
      end
    end else if (win0_hit || win1_hit) begin
      o_window = 1'b1;
    end else begin
      o_cause = CAUSE_NO_BAR;
    end
  end

  assign o_non_posted = o_np_type && !o_malformed;

  // BAR0 ACCESS
  assign o_dw_valid[0] = (length_dw == LENGTH_FULL_W'(1)) || (length_dw == LENGTH_FULL_W'(2));
  assign o_dw_valid[1] = (length_dw == LENGTH_FULL_W'(2));
  assign o_table_dw_en[0] = o_dw_valid[0] && (!has_data || (dw1.first_be == 4'hF));
  assign o_table_dw_en[1] = o_dw_valid[1] && (!has_data || (dw1.last_be == 4'hF));

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^{
    dw0.tag9,
    dw0.tc,
    dw0.tag8,
    dw0.ido,
    dw0.ln,
    dw0.th,
    dw0.td,
    dw0.ro,
    dw0.ns,
    dw1.requester_id,
    dw1.tag,
    cfg_dw2.bus,
    cfg_dw2.device,
    cfg_dw2.reserved_hi,
    cfg_dw2.register_dw,
    cfg_dw2.reserved_lo,
    i_hdr[3],
    i_address[1:0],
    i_cfg_state.bar2_base[WIN0_SHIFT-1:0],
    i_cfg_state.bar4_base[WIN1_SHIFT-1:0],
    i_cfg_state.master_enable,
    i_cfg_state.mrrs,
    i_cfg_state.ext_tag,
    i_cfg_state.ro_enable,
    i_cfg_state.ns_enable,
    i_cfg_state.id,
    i_cfg_state.msix_enable,
    i_cfg_state.msix_mask
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {o_malformed, o_bar0, o_window, o_completion, o_op, o_cause, o_non_posted}
  ));

  a_one_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(
      {o_bar0, o_peer, o_window, o_completion}
  ));

  a_peer_is_bar0_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_peer |-> kind_mem && has_data && !dw0.ep && !o_malformed && bar0_hit &&
                            i_cfg_state.mem_enable && o_dw_valid[0] && o_op == LOC_BAR0_WRITE);

  a_completion_well_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_completion |-> kind_cpl && !o_malformed && !is_prefix && !o_np_type);

  a_hit_needs_memory_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && (o_bar0 || o_window) |-> kind_mem && !o_malformed && i_cfg_state.mem_enable);

  a_bar0_offer_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_bar0 |-> o_dw_valid[0] && !(has_data && dw0.ep));

  a_malformed_needs_no_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && o_malformed |-> !o_non_posted && o_cause == CAUSE_MALFORMED);
`endif

endmodule
