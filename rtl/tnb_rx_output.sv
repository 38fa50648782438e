// S4 of the receive pipeline: outputs to ord and cfg, payload beats, drops and the non-posted grant.
module tnb_rx_output
  import tnb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_func_reset,  // own side in function reset
    input logic i_link_reset,  // own link down or in hot reset
    input logic i_fail,  // own side failed in an event
    input logic i_fail_stall,  // that event is an egress stall
    input logic [2:0] i_held,  // requests held through the reset, with their grants
    input logic i_s0_granted,  // S0 holds a TLP sent on a grant
    input logic i_s1_granted,  // S1 holds one that came from S0
    input logic i_epoch,
    input logic [2:0] i_mps,  // own side's MPS code
    input logic i_all_ones,
    input logic i_valid,  // S3
    input logic i_blocked,
    input tlp_hdr_t i_hdr,
    input logic [63:0] i_data,
    input logic [1:0] i_table_hit,
    input logic i_has_pld,
    input logic i_cfg_write,
    input logic i_malformed,
    input logic i_np_type,
    input logic i_posted_write,
    input logic i_bar0,
    input logic i_peer,
    input logic i_completion_type,
    input logic i_forward,
    input logic i_forward_write,
    input logic i_forward_read,
    input logic i_marker,
    input logic i_counted,
    input logic i_numbered,
    input logic i_completion,
    input loc_op_e i_op,
    input cause_e i_cause,
    input logic i_non_posted,
    input logic i_abort,
    input logic [1:0] i_dw_valid,
    input logic [BAR0_SHIFT-1:2] i_offset,  // BAR0 offset of a peer write
    input logic [63:2] i_translated,
    input logic [COST_W-1:0] i_cost_small,
    input logic [COST_W-1:0] i_cost_large,
    input logic [ARRIVAL_W-1:0] i_stamp,
    input logic i_take_first,  // first payload beat taken from RX
    input logic i_take_body,  // a later payload beat taken from RX
    input logic i_tlast,
    input logic i_beat_error,  // the beat breaks the Length
    input logic [DATA_W-1:0] i_tdata,
    output logic o_p_hdr_valid,
    output p_desc_t o_p_hdr,
    output logic o_p_drop,
    output logic o_pld_valid,
    output logic [DATA_W-1:0] o_pld_data,
    output logic o_pld_commit,
    output logic o_pld_abort,
    output logic o_np_valid,
    output np_desc_t o_np_desc,
    input logic i_np_release,
    input logic i_cost_release_valid,
    input logic [COST_W-1:0] i_cost_release,
    output logic o_cpl_valid,
    output tlp_hdr_t o_cpl_hdr,
    output logic [ARRIVAL_W-1:0] o_cpl_stamp,
    output logic o_cpl_beat_valid,
    output logic [DATA_W-1:0] o_cpl_beat_data,
    output logic o_cpl_beat_last,
    output logic o_cpl_abort,
    output logic o_loc_valid,
    output loc_req_t o_loc_req,
    input logic i_loc_release,
    output logic o_drop,
    output logic o_cont_hdr_valid,
    output tlp_hdr_t o_cont_hdr,
    output logic o_np_grant,
    output logic o_s4_valid,
    output logic o_s4_out,  // the TLP in S4 leaves in this cycle
    output logic o_s4_cfg_write,
    output logic o_s4_blocked,
    output logic o_s4_blocked_now,
    output logic o_s4_traffic,  // window or peer TLP
    output logic o_cpl_clean,  // completion leaves S4 with its Length kept
    output logic o_cont_drop  // counted write dropped by containment, without a log
);

  localparam int DELAY = 3;  // payload register stages, header beat S0 to S3

  // STAGE REGISTERS
  logic flush;  // function reset, every TLP in the pipeline is discarded
  logic s4_valid_r;
  logic s4_valid_nxt;
  tlp_hdr_t s4_hdr_r;
  logic [63:0] s4_data_r;
  logic [1:0] s4_table_hit_r;
  logic s4_cfg_write_r;
  logic s4_blocked_r;
  logic s4_malformed_r;
  logic s4_np_type_r;
  logic s4_forward_r;  // window write for the P queue
  logic s4_marker_r;  // peer write for the P queue
  logic s4_read_r;  // read for the NP queue
  logic s4_completion_r;
  logic s4_local_r;  // answered or consumed by cfg
  logic [ARRIVAL_W-1:0] s4_stamp_r;
  loc_op_e s4_op_r;
  cause_e s4_cause_r;
  logic s4_non_posted_r;
  logic s4_abort_r;
  logic [1:0] s4_dw_valid_r;
  logic [63:2] s4_address_r;
  logic [COST_W-1:0] s4_cost_small_r;
  logic [COST_W-1:0] s4_cost_large_r;
  logic s4_done_r;  // last payload beat has passed
  logic s4_done_nxt;
  logic s4_error_r;  // a later payload beat broke the Length
  logic s4_error_nxt;
  logic s4_blocked_nxt;
  logic s4_blocked_now;  // blocked, or blocked by the epoch of this cycle
  logic s4_counted;  // window or peer write for the P queue
  logic s4_numbered_r;  // counted write with an arrival number
  logic s4_dropped;  // counted write dropped by containment at its end

  logic [DELAY-1:0] pipe_valid_r;
  logic [DELAY-1:0] pipe_first_r;
  logic [DELAY-1:0] pipe_last_r;
  logic [DELAY-1:0] pipe_error_r;
  logic [DATA_W-1:0] pipe_data_r[DELAY];

  assign flush = i_func_reset;

  // PAYLOAD DELAY
  logic pipe_first_out;
  logic pipe_body_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[DELAY-2:0], i_take_first || i_take_body};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_first_r <= {pipe_first_r[DELAY-2:0], i_take_first};
    pipe_last_r <= {pipe_last_r[DELAY-2:0], i_tlast};
    pipe_error_r <= {pipe_error_r[DELAY-2:0], i_beat_error};
    pipe_data_r[0] <= i_tdata;
    for (int stage = 1; stage < DELAY; stage++) begin
      pipe_data_r[stage] <= pipe_data_r[stage-1];
    end
  end

  assign pipe_first_out = pipe_valid_r[DELAY-1] && pipe_first_r[DELAY-1];
  assign pipe_body_out  = pipe_valid_r[DELAY-1] && !pipe_first_r[DELAY-1];

  // PAYLOAD BEATS
  tnb_rx_payload u_payload (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_write         (i_counted),
      .i_drop          (s4_dropped),
      .i_completion    (i_completion),
      .i_hdr           (i_hdr),
      .i_stamp         (i_stamp),
      .i_has_pld       (i_has_pld),
      .i_first         (pipe_first_out),
      .i_body          (pipe_body_out),
      .i_last          (pipe_last_r[DELAY-1]),
      .i_error         (pipe_error_r[DELAY-1]),
      .i_data          (pipe_data_r[DELAY-1]),
      .o_pld_valid     (o_pld_valid),
      .o_pld_data      (o_pld_data),
      .o_pld_commit    (o_pld_commit),
      .o_pld_abort     (o_pld_abort),
      .o_cpl_valid     (o_cpl_valid),
      .o_cpl_hdr       (o_cpl_hdr),
      .o_cpl_stamp     (o_cpl_stamp),
      .o_cpl_beat_valid(o_cpl_beat_valid),
      .o_cpl_beat_data (o_cpl_beat_data),
      .o_cpl_beat_last (o_cpl_beat_last),
      .o_cpl_abort     (o_cpl_abort)
  );

  // S4 OUTPUT
  tlp_dw0_t s4_dw0;
  tlp_req_dw1_t s4_dw1;
  logic s4_out;
  logic s4_error;
  logic s4_push;
  logic s4_cont;  // window traffic handled at ingress by containment
  logic [COST_W-1:0] s4_cost;

  // A function reset discards the TLP in S4 without a response. A write counted at S3
  // is dropped so that its number retires, and its beats are rolled back.
  assign s4_dw0 = s4_hdr_r[0];
  assign s4_dw1 = s4_hdr_r[1];
  assign s4_out = s4_valid_r && !flush && (s4_done_r || (pipe_body_out && pipe_last_r[DELAY-1]));
  assign s4_error = s4_error_r || (pipe_body_out && pipe_error_r[DELAY-1]);
  assign s4_blocked_now = s4_blocked_r || i_epoch;
  assign s4_counted = s4_forward_r || s4_marker_r;
  assign s4_dropped = s4_counted && s4_blocked_now;
  assign s4_push = s4_counted && !s4_error && !s4_blocked_now;
  assign s4_cont = s4_blocked_now && !s4_error && (s4_counted || s4_read_r);
  assign s4_valid_nxt = !flush && (i_valid || (s4_valid_r && !s4_out));
  assign s4_blocked_nxt = i_valid ? (i_blocked || i_epoch) : s4_blocked_now;

  // The cost is taken at the MPS of the cycle the read is classified
  assign s4_cost = (mps_bytes(i_mps) == 9'd128) ? s4_cost_small_r : s4_cost_large_r;

  always_comb begin
    s4_done_nxt  = s4_done_r;
    s4_error_nxt = s4_error_r;
    if (i_valid) begin
      s4_done_nxt  = !i_has_pld || (pipe_first_out && pipe_last_r[DELAY-1]);
      s4_error_nxt = 1'b0;
    end else if (pipe_body_out) begin
      s4_done_nxt  = s4_done_r || pipe_last_r[DELAY-1];
      s4_error_nxt = s4_error_r || pipe_error_r[DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r   <= 1'b0;
      s4_done_r    <= 1'b0;
      s4_error_r   <= 1'b0;
      s4_blocked_r <= 1'b0;
    end else begin
      s4_valid_r   <= s4_valid_nxt;
      s4_done_r    <= s4_done_nxt;
      s4_error_r   <= s4_error_nxt;
      s4_blocked_r <= s4_blocked_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s4_hdr_r <= i_hdr;
      s4_data_r <= i_data;
      s4_table_hit_r <= i_bar0 ? i_table_hit : 2'b00;
      s4_cfg_write_r <= i_cfg_write;
      s4_malformed_r <= i_malformed;
      s4_np_type_r <= i_np_type;
      s4_forward_r <= i_forward_write;
      s4_marker_r <= i_marker;
      s4_numbered_r <= i_numbered;
      s4_read_r <= i_forward_read;
      s4_completion_r <= i_completion_type;
      s4_local_r <= !i_forward && !i_completion_type && !i_peer;
      s4_stamp_r <= i_stamp;
      s4_op_r <= i_op;
      s4_cause_r <= i_cause;
      s4_non_posted_r <= i_non_posted;
      s4_abort_r <= i_abort;
      s4_dw_valid_r <= i_dw_valid;
      s4_address_r <= i_peer ? {(64 - BAR0_SHIFT)'(0), i_offset} : i_translated;
      s4_cost_small_r <= i_cost_small;
      s4_cost_large_r <= i_cost_large;
    end
  end

  assign o_p_hdr_valid = s4_out && s4_push;
  assign o_p_hdr.drop = 1'b0;
  assign o_p_hdr.marker = s4_marker_r;
  assign o_p_hdr.address = s4_address_r;
  assign o_p_hdr.length = s4_dw0.length;
  assign o_p_hdr.first_be = s4_dw1.first_be;
  assign o_p_hdr.last_be = s4_dw1.last_be;
  assign o_p_hdr.tc = s4_dw0.tc;
  assign o_p_hdr.ido = s4_dw0.ido;
  assign o_p_hdr.ro = s4_dw0.ro;
  assign o_p_hdr.ns = s4_dw0.ns;
  assign o_p_hdr.ep = s4_dw0.ep;
  assign o_p_hdr.beats = BEATS_W'(length_beats(s4_dw0.length));

  assign o_p_drop = s4_numbered_r && ((s4_out && !s4_push) || (s4_valid_r && flush));

  // A blocked read keeps its place and its cost, and the tag tracker answers it
  assign o_np_valid = s4_out && s4_read_r;
  assign o_np_desc.answer_only = s4_blocked_now;
  assign o_np_desc.address = s4_address_r;
  assign o_np_desc.length = s4_dw0.length;
  assign o_np_desc.first_be = s4_dw1.first_be;
  assign o_np_desc.last_be = s4_dw1.last_be;
  assign o_np_desc.tc = s4_dw0.tc;
  assign o_np_desc.ido = s4_dw0.ido;
  assign o_np_desc.ro = s4_dw0.ro;
  assign o_np_desc.ns = s4_dw0.ns;
  assign o_np_desc.requester_id = s4_dw1.requester_id;
  assign o_np_desc.tag = {s4_dw0.tag9, s4_dw0.tag8, s4_dw1.tag};
  assign o_np_desc.cost = s4_cost;
  assign o_np_desc.stamp = s4_stamp_r;

  // A payload that broke its Length is logged by cfg as malformed, whatever its route
  assign o_loc_valid = s4_out && (s4_local_r || s4_error);
  assign o_loc_req.op = s4_error ? LOC_REFUSE : s4_op_r;
  assign o_loc_req.cause = s4_error ? CAUSE_MALFORMED : s4_cause_r;
  assign o_loc_req.non_posted = s4_non_posted_r && !s4_error;
  assign o_loc_req.abort = s4_abort_r && !s4_error;
  assign o_loc_req.hdr = s4_hdr_r;
  assign o_loc_req.dw_valid = s4_dw_valid_r;
  assign o_loc_req.data = s4_data_r;
  assign o_loc_req.table_hit = s4_table_hit_r;

  // CONTAINMENT
  assign o_drop = s4_out && s4_cont && s4_counted;
  assign o_cont_hdr_valid = s4_out && s4_cont;
  assign o_cont_hdr = s4_hdr_r;

  // NON-POSTED GRANT
  tnb_rx_grant u_grant (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_func_reset        (i_func_reset),
      .i_link_reset        (i_link_reset),
      .i_fail              (i_fail),
      .i_fail_stall        (i_fail_stall),
      .i_held              (i_held),
      .i_s0_granted        (i_s0_granted),
      .i_s1_granted        (i_s1_granted),
      .i_mps               (i_mps),
      .i_all_ones          (i_all_ones),
      .i_classified        (s4_out && s4_np_type_r),
      .i_forwarded         (s4_read_r),
      .i_malformed         (s4_malformed_r || s4_error),
      .i_cost              (s4_cost),
      .i_np_release        (i_np_release),
      .i_loc_release       (i_loc_release),
      .i_cost_release_valid(i_cost_release_valid),
      .i_cost_release      (i_cost_release),
      .o_np_grant          (o_np_grant)
  );

  // STAGE STATE
  assign o_s4_valid = s4_valid_r;
  assign o_s4_out = s4_out;
  assign o_s4_cfg_write = s4_cfg_write_r;
  assign o_s4_blocked = s4_blocked_r;
  assign o_s4_blocked_now = s4_blocked_now;
  assign o_s4_traffic = s4_counted || s4_read_r;
  assign o_cpl_clean = s4_out && s4_completion_r && !s4_error;
  assign o_cont_drop = s4_out && s4_dropped && !s4_error;

  // UNUSED BITS
  logic unused_bits;

  assign unused_bits = ^{s4_dw0, s4_dw1};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic commit_open_r;
  logic [ARRIVAL_W-1:0] p_outcomes_r;  // pushes and drops of counted writes

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_open_r <= 1'b0;
      p_outcomes_r  <= '0;
    end else begin
      commit_open_r <= (commit_open_r || o_pld_commit) && !o_p_hdr_valid;
      p_outcomes_r  <= p_outcomes_r + ARRIVAL_W'(o_p_hdr_valid || o_p_drop);
    end
  end

  a_first_beat_meets_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_first_out == (i_valid && i_has_pld));

  a_body_beat_has_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pipe_body_out |-> s4_valid_r && !s4_done_r);

  // A function reset discards S3 and S4 together
  a_s4_free_for_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !flush |-> !s4_valid_r || s4_out);

  a_beat_only_in_kept_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pld_valid |-> !flush && ((i_forward && i_posted_write) ||
                                   (s4_valid_r && s4_counted && !s4_error_r)));

  // A counted write leaves S4 in the cycle of its commit, so a drop never meets a
  // committed payload
  a_commit_with_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_commit |-> o_p_hdr_valid);

  a_no_beat_with_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_abort |-> !o_pld_valid);

  a_header_pairs_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid |-> commit_open_r || o_pld_commit);

  a_commit_pairs_with_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pld_commit |-> !commit_open_r);

  a_forward_within_max_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid |-> o_p_hdr.beats != '0 && o_p_hdr.beats <= BEATS_W'(MAX_PAYLOAD_BEATS));

  a_one_output_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_loc_valid, o_p_hdr_valid, o_np_valid, o_cpl_clean, o_cont_drop}
  ));

  a_func_reset_empties_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_func_reset |=> pipe_valid_r == '0);

  a_drop_has_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_drop |-> o_loc_valid || o_drop || flush);

  a_push_or_drop_per_counted_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ARRIVAL_W'(i_stamp - p_outcomes_r) == ARRIVAL_W'(s4_valid_r && s4_numbered_r));

  a_numbered_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && s4_numbered_r |-> s4_counted);

  a_unnumbered_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && s4_counted && !s4_numbered_r |-> s4_blocked_r);

  a_forwarded_read_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_valid |-> s4_np_type_r && !s4_malformed_r && !s4_error && !s4_cfg_write_r);

  a_completion_beat_has_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cpl_beat_valid |-> o_cpl_valid ||
                           (s4_valid_r && s4_completion_r && !s4_done_r && !s4_error_r));

  a_completion_not_to_ord :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_cpl_beat_valid && o_pld_valid) && !(o_cpl_abort && o_pld_abort));

  // Containment
  a_blocked_write_not_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid |-> !s4_blocked_r && !i_epoch);

  a_blocked_read_answer_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_valid |-> o_np_desc.answer_only == (s4_blocked_r || i_epoch));

  a_drop_retires_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop |-> (o_p_drop == s4_numbered_r) && o_cont_hdr_valid && !o_loc_valid && !o_p_hdr_valid);

  a_cont_hdr_for_window_traffic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cont_hdr_valid |-> o_drop || (o_np_valid && o_np_desc.answer_only));

  // Markers
  a_marker_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p_hdr_valid && o_p_hdr.marker |-> (o_p_hdr.length == LENGTH_W'(1) ||
                                           o_p_hdr.length == LENGTH_W'(2)) &&
                                          o_p_hdr.beats == BEATS_W'(1) &&
                                          o_p_hdr.address[63:BAR0_SHIFT] == '0 &&
                                          !o_p_hdr.ep && !o_p_hdr.drop);

  a_marker_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> !(s4_marker_r && (s4_forward_r || s4_read_r || s4_local_r ||
                                       s4_completion_r)));
`endif

endmodule
