// Posted, non-posted and completion queues of one direction under the ordering rules.
module tnb_ord
  import tnb_pkg::*;
// The sizes take the names of the package values they default to
// verilator lint_off VARHIDDEN
#(
    parameter int P_HDR_DEPTH = tnb_pkg::P_HDR_DEPTH,
    parameter int NP_DEPTH    = tnb_pkg::NP_DEPTH,
    parameter int CPL_DEPTH   = tnb_pkg::CPL_DEPTH,  // one descriptor per tag of tnb_npt
    parameter int ARRIVAL_W   = tnb_pkg::ARRIVAL_W   // low bits of the package-wide stamps
    // verilator lint_on VARHIDDEN
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_event,
    input  logic                      i_src_fail,        // side X failed in this event
    input  logic                      i_dst_fail,        // side Y failed in this event
    input  logic                      i_p_hdr_valid,
    input  p_desc_t                   i_p_hdr,
    input  logic                      i_p_drop,          // counted write dropped after S3
    input  logic                      i_pld_valid,
    input  logic      [   DATA_W-1:0] i_pld_data,
    input  logic                      i_pld_commit,
    input  logic                      i_pld_abort,
    output logic      [          5:0] o_p_hdr_free,
    output logic      [          7:0] o_pld_free,
    output logic                      o_p_valid,
    output p_desc_t                   o_p_desc,
    input  logic                      i_p_pop,
    output logic                      o_pld_valid,
    output logic      [   DATA_W-1:0] o_pld_data,
    input  logic                      i_pld_pop,
    input  logic                      i_pld_trim,        // drop every beat behind those still owed
    input  logic      [P_PLD_PTR_W:0] i_pld_owed,        // beats owed from the pop pointer
    input  logic                      i_p_retire,        // only or second part of a write taken
    input  logic                      i_np_valid,
    input  np_desc_t                  i_np_desc,
    output logic                      o_np_valid,
    output np_desc_t                  o_np_desc,
    input  logic                      i_np_pop,
    input  logic                      i_np_head_issued,
    output logic                      o_np_release,
    output logic                      o_ans_valid,
    output np_desc_t                  o_ans_desc,
    input  logic                      i_ans_pop,
    input  logic                      i_cpld_valid,
    input  cpl_desc_t                 i_cpld_desc,
    output logic                      o_cpld_valid,
    output cpl_desc_t                 o_cpld_desc,
    input  logic                      i_cpld_pop,
    output logic                      o_idle
);

  // SIZES
  localparam int DESC_W = $bits(p_desc_t);
  localparam int HDR_COUNT_W = $clog2(P_HDR_DEPTH + 1);
  localparam int PLD_PTR_W = P_PLD_PTR_W + 1;  // RAM address and wrap bit
  localparam int PREFETCH_DEPTH = 2;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int ARRIVALS = 2 ** ARRIVAL_W;
  localparam int UNRETIRED_MAX = ARRIVALS / 2 - 1;  // keeps every stamp compare inside half the ring
  localparam int PUSHED_DEPTH = ARRIVALS / 2;
  localparam int PUSHED_COUNT_W = $clog2(PUSHED_DEPTH + 1);
  localparam int NP_COUNT_W = $clog2(NP_DEPTH + 1);
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int ROOM_W = $bits(o_p_hdr_free);

  // The room toward rx keeps its package width, and the free numbers share the header count
  if (HDR_COUNT_W > ROOM_W || UNRETIRED_MAX >= 2 ** HDR_COUNT_W) begin : g_bad_room
    $error("tnb_ord: P_HDR_DEPTH and ARRIVAL_W do not fit the header room");
  end

  if (ARRIVAL_W > tnb_pkg::ARRIVAL_W) begin : g_bad_arrival
    $error("tnb_ord: ARRIVAL_W is wider than the stamps of the descriptors");
  end

  // HEADER FIFO
  p_desc_t                   hdr_head;
  logic                      hdr_full;
  logic    [HDR_COUNT_W-1:0] hdr_count;
  logic    [HDR_COUNT_W-1:0] hdr_fifo_free;
  logic    [HDR_COUNT_W-1:0] hdr_free_r;
  logic    [HDR_COUNT_W-1:0] hdr_free_nxt;

  tnb_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(P_HDR_DEPTH)
  ) u_p_hdr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_p_hdr_valid),
      .i_data (i_p_hdr),
      .i_pop  (i_p_pop),
      .o_valid(o_p_valid),
      .o_data (hdr_head),
      .o_full (hdr_full),
      .o_count(hdr_count),
      .o_free (hdr_fifo_free)
  );

  // Free entries have a counter of their own, so o_p_hdr_free comes straight from a flop
  always_comb begin
    case ({
      i_p_hdr_valid, i_p_pop
    })
      2'b10:   hdr_free_nxt = hdr_free_r - 1'b1;
      2'b01:   hdr_free_nxt = hdr_free_r + 1'b1;
      default: hdr_free_nxt = hdr_free_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_free_r <= HDR_COUNT_W'(P_HDR_DEPTH);
    end else begin
      hdr_free_r <= hdr_free_nxt;
    end
  end

  // DROP COUNT
  // On an event every header still in the FIFO after this cycle's pop, and the one pushed in
  // this cycle, is dropped. They are the oldest entries, so a count from the head is enough.
  logic [HDR_COUNT_W-1:0] hdr_count_nxt;
  logic [HDR_COUNT_W-1:0] drop_left_r;
  logic [HDR_COUNT_W-1:0] drop_left_nxt;
  logic                   head_drop_r;

  always_comb begin
    case ({
      i_p_hdr_valid, i_p_pop
    })
      2'b10:   hdr_count_nxt = hdr_count + 1'b1;
      2'b01:   hdr_count_nxt = hdr_count - 1'b1;
      default: hdr_count_nxt = hdr_count;
    endcase

    drop_left_nxt = drop_left_r;
    if (i_event) begin
      drop_left_nxt = hdr_count_nxt;
    end else if (i_p_pop && (drop_left_r != '0)) begin
      drop_left_nxt = drop_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_left_r <= '0;
      head_drop_r <= 1'b0;
    end else begin
      drop_left_r <= drop_left_nxt;
      head_drop_r <= (drop_left_nxt != '0);
    end
  end

  always_comb begin
    o_p_desc      = hdr_head;
    o_p_desc.drop = head_drop_r;
  end

  // PAYLOAD POINTERS
  // The write pointer runs ahead over the beats of the TLP being received, and
  // the commit pointer marks the end of the last whole TLP. The read pointer is
  // the next RAM read and the pop pointer the next beat for the reader, so the
  // beats between them are in the RAM output or the prefetch FIFO.
  logic [PLD_PTR_W-1:0] pld_wr_ptr_r;
  logic [PLD_PTR_W-1:0] pld_wr_ptr_nxt;
  logic [PLD_PTR_W-1:0] pld_wr_ptr_inc;
  logic [PLD_PTR_W-1:0] pld_commit_ptr_r;
  logic [PLD_PTR_W-1:0] pld_commit_ptr_nxt;
  logic [PLD_PTR_W-1:0] pld_rd_ptr_r;
  logic [PLD_PTR_W-1:0] pld_rd_ptr_nxt;
  logic [PLD_PTR_W-1:0] pld_pop_ptr_r;
  logic [PLD_PTR_W-1:0] pld_pop_ptr_nxt;
  logic [PLD_PTR_W-1:0] pld_free_r;
  logic [PLD_PTR_W-1:0] pld_free_nxt;

  // TRIM
  // In the cycle after an event the egress names the beats it still reads, those of the TLPs it
  // will finish and of the markers it keeps. Every beat behind them belongs to a dropped write or
  // to a write that rx is receiving and will drop, so the write and commit pointers go back to
  // the end of the owed beats one cycle later. The egress pops only owed beats in between.
  logic                 trim_r;
  logic [PLD_PTR_W-1:0] trim_end_r;  // pointer past the last owed beat

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_r <= 1'b0;
    end else begin
      trim_r <= i_pld_trim;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pld_trim) begin
      trim_end_r <= pld_pop_ptr_r + i_pld_owed;
    end
  end

  always_comb begin
    pld_wr_ptr_inc = pld_wr_ptr_r + 1'b1;

    pld_wr_ptr_nxt = pld_wr_ptr_r;
    if (trim_r) begin
      pld_wr_ptr_nxt = trim_end_r;
    end else if (i_pld_abort) begin
      pld_wr_ptr_nxt = pld_commit_ptr_r;
    end else if (i_pld_valid) begin
      pld_wr_ptr_nxt = pld_wr_ptr_inc;
    end

    pld_commit_ptr_nxt = pld_commit_ptr_r;
    if (trim_r) begin
      pld_commit_ptr_nxt = trim_end_r;
    end else if (i_pld_valid && i_pld_commit) begin
      pld_commit_ptr_nxt = pld_wr_ptr_inc;
    end
  end

  // PAYLOAD READ AND PREFETCH
  // A RAM read is issued only when the prefetch FIFO can take its data whatever
  // the reader does next cycle, so the read never depends on i_pld_pop and the
  // RAM output never has to hold. The RAM output feeds the reader directly while
  // the prefetch FIFO is empty, which makes a committed beat visible two cycles
  // after its commit.
  //
  // A trim can find beats past the owed ones already read. The read pointer goes back to the
  // trim point and those beats stay behind the owed ones as stale beats, which are popped here
  // once they reach the head. Flushing them at once would leave a gap in the TLP on the port.
  // No RAM read is issued while stale beats are held, so they stay the youngest.
  localparam int STALE_W = $clog2(PREFETCH_DEPTH + 1);

  logic                        ram_read;
  logic                        ram_valid_r;
  logic [          DATA_W-1:0] ram_rdata;
  logic                        direct_pop;
  logic                        prefetch_push;
  logic                        prefetch_pop;
  logic                        prefetch_valid;
  logic                        prefetch_full;
  logic [          DATA_W-1:0] prefetch_data;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic [PREFETCH_COUNT_W-1:0] prefetch_free;
  logic [         STALE_W-1:0] stale_r;  // read beats behind the owed ones, to be discarded
  logic [         STALE_W-1:0] stale_nxt;
  logic                        stale_pop;
  logic                        head_pop;
  logic [       PLD_PTR_W-1:0] read_ahead;  // beats read past the pop pointer, with this read
  logic [       PLD_PTR_W-1:0] owed_ahead;  // owed beats past the pop pointer

  always_comb begin
    ram_read = i_rst_n && (pld_rd_ptr_r != pld_commit_ptr_r) && (stale_r == '0)
        && (prefetch_count + PREFETCH_COUNT_W'(ram_valid_r) < PREFETCH_COUNT_W'(PREFETCH_DEPTH));

    stale_pop = (stale_r != '0) && (pld_rd_ptr_r == pld_pop_ptr_r);
    head_pop = i_pld_pop || stale_pop;
    direct_pop = head_pop && !prefetch_valid;
    prefetch_pop = head_pop && prefetch_valid;
    prefetch_push = ram_valid_r && !direct_pop;

    pld_pop_ptr_nxt = pld_pop_ptr_r + PLD_PTR_W'(i_pld_pop);

    // The pop of this cycle takes an owed beat, so the compare leaves it out
    pld_rd_ptr_nxt = pld_rd_ptr_r + PLD_PTR_W'(ram_read);
    stale_nxt = stale_r - STALE_W'(stale_pop);
    read_ahead = pld_rd_ptr_nxt - pld_pop_ptr_r;
    owed_ahead = trim_end_r - pld_pop_ptr_r;
    if (trim_r && (read_ahead > owed_ahead)) begin
      pld_rd_ptr_nxt = trim_end_r;
      stale_nxt = stale_nxt + STALE_W'(read_ahead - owed_ahead);
    end

    // Beats count as used until they are popped
    pld_free_nxt = PLD_PTR_W'(pld_pop_ptr_nxt + PLD_PTR_W'(P_PLD_DEPTH) - pld_wr_ptr_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pld_wr_ptr_r     <= '0;
      pld_commit_ptr_r <= '0;
      pld_rd_ptr_r     <= '0;
      pld_pop_ptr_r    <= '0;
      pld_free_r       <= PLD_PTR_W'(P_PLD_DEPTH);
      ram_valid_r      <= 1'b0;
      stale_r          <= '0;
    end else begin
      pld_wr_ptr_r     <= pld_wr_ptr_nxt;
      pld_commit_ptr_r <= pld_commit_ptr_nxt;
      pld_rd_ptr_r     <= pld_rd_ptr_nxt;
      pld_pop_ptr_r    <= pld_pop_ptr_nxt;
      pld_free_r       <= pld_free_nxt;
      ram_valid_r      <= ram_read;
      stale_r          <= stale_nxt;
    end
  end

  // Both ports are held idle in reset. Pointers and i_pld_valid are undefined until
  // the first reset edge, and the macro must never see a read and a write of one address.
  tnb_ram_1r1w #(
      .DEPTH(P_PLD_DEPTH),
      .WIDTH(DATA_W)
  ) u_p_pld_ram (
      .i_clk  (i_clk),
      .i_wen  (i_rst_n && i_pld_valid),
      .i_waddr(pld_wr_ptr_r[P_PLD_PTR_W-1:0]),
      .i_wdata(i_pld_data),
      .i_ren  (ram_read),
      .i_raddr(pld_rd_ptr_r[P_PLD_PTR_W-1:0]),
      .o_rdata(ram_rdata)
  );

  tnb_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_p_pld_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (prefetch_push),
      .i_data (ram_rdata),
      .i_pop  (prefetch_pop),
      .o_valid(prefetch_valid),
      .o_data (prefetch_data),
      .o_full (prefetch_full),
      .o_count(prefetch_count),
      .o_free (prefetch_free)
  );

  // ARRIVAL NUMBERS
  // Writes are numbered in the order of their pushes and drops. A drop retires its own
  // number at once, and a retire from the egress retires the oldest pushed write not yet
  // retired, whose number heads the pushed-number FIFO. The retire pointer steps over
  // one retired number per cycle and clears its flag, which is faster than numbers are
  // handed out because every write takes at least two RX beats.
  //
  // The egress retire is registered before it is used. It follows the TX handshake, and
  // taken straight into the retire flags it put the TX ready and link inputs on the header
  // room. Reads and completions then become eligible one cycle later, which is always safe.
  logic                      p_retire_r;
  logic [     ARRIVAL_W-1:0] arrival_r;  // number of the next push or drop
  logic [     ARRIVAL_W-1:0] arrival_nxt;
  logic [     ARRIVAL_W-1:0] retire_ptr_r;  // oldest number not retired
  logic [     ARRIVAL_W-1:0] retire_ptr_nxt;
  logic [      ARRIVALS-1:0] retired_r;
  logic [      ARRIVALS-1:0] retired_nxt;
  logic                      retire_step;
  logic                      pushed_valid;
  logic [     ARRIVAL_W-1:0] pushed_number;
  logic                      pushed_full;
  logic [PUSHED_COUNT_W-1:0] pushed_count;
  logic [PUSHED_COUNT_W-1:0] pushed_free;

  tnb_fifo #(
      .WIDTH(ARRIVAL_W),
      .DEPTH(PUSHED_DEPTH)
  ) u_pushed_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_p_hdr_valid),
      .i_data (arrival_r),
      .i_pop  (p_retire_r),
      .o_valid(pushed_valid),
      .o_data (pushed_number),
      .o_full (pushed_full),
      .o_count(pushed_count),
      .o_free (pushed_free)
  );

  always_comb begin
    arrival_nxt = arrival_r + ARRIVAL_W'(i_p_hdr_valid || i_p_drop);

    retired_nxt = retired_r;
    if (p_retire_r) begin
      retired_nxt[pushed_number] = 1'b1;
    end
    if (i_p_drop) begin
      retired_nxt[arrival_r] = 1'b1;
    end

    retire_step = retired_nxt[retire_ptr_r];
    if (retire_step) begin
      retired_nxt[retire_ptr_r] = 1'b0;
    end
    retire_ptr_nxt = retire_ptr_r + ARRIVAL_W'(retire_step);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_retire_r   <= 1'b0;
      arrival_r    <= '0;
      retire_ptr_r <= '0;
      retired_r    <= '0;
    end else begin
      p_retire_r   <= i_p_retire;
      arrival_r    <= arrival_nxt;
      retire_ptr_r <= retire_ptr_nxt;
      retired_r    <= retired_nxt;
    end
  end

  // HEADER ROOM
  // Free header entries are also limited by free arrival numbers, so that writes
  // dropped behind a stalled write can never push the unretired span past UNRETIRED_MAX.
  logic [HDR_COUNT_W-1:0] number_free_r;  // UNRETIRED_MAX less the numbers not yet passed
  logic [HDR_COUNT_W-1:0] number_free_nxt;
  logic [HDR_COUNT_W-1:0] p_hdr_free_r;
  logic [HDR_COUNT_W-1:0] p_hdr_free_nxt;

  assign number_free_nxt = number_free_r - HDR_COUNT_W'(i_p_hdr_valid || i_p_drop) +
      HDR_COUNT_W'(retire_step);
  assign p_hdr_free_nxt = (hdr_free_nxt < number_free_nxt) ? hdr_free_nxt : number_free_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      number_free_r <= HDR_COUNT_W'(UNRETIRED_MAX);
      p_hdr_free_r  <= HDR_COUNT_W'(P_HDR_DEPTH);
    end else begin
      number_free_r <= number_free_nxt;
      p_hdr_free_r  <= p_hdr_free_nxt;
    end
  end

  // NON-POSTED QUEUE
  // Dropped reads are popped here one per cycle, and reads answered only go to the tag
  // tracker. Neither is ever shown to the egress.
  logic     [NP_COUNT_W-1:0] np_count;
  logic                      np_release_r;
  logic                      np_drop_valid;
  logic                      np_drop_pop;
  logic                      np_pop_any;
  logic                      np_mark_drop;
  logic                      np_mark_answer;
  np_desc_t                  np_head;

  assign np_mark_drop   = i_event && i_src_fail;
  assign np_mark_answer = i_event && i_dst_fail && !i_src_fail;
  assign np_drop_pop    = np_drop_valid;
  assign np_pop_any     = i_np_pop || i_ans_pop || np_drop_pop;

  tnb_ord_queue #(
      .WIDTH    ($bits(np_desc_t)),
      .DEPTH    (NP_DEPTH),
      .MARKS    (1'b1),
      .ARRIVAL_W(ARRIVAL_W)
  ) u_np_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_retire_ptr  (retire_ptr_r),
      .i_push        (i_np_valid),
      .i_data        (i_np_desc),
      .i_bypass      (1'b0),
      .i_push_answer (i_np_desc.answer_only),
      .i_all_eligible(1'b0),
      .i_mark_drop   (np_mark_drop),
      .i_mark_answer (np_mark_answer),
      .i_keep_head   (i_np_head_issued),
      .o_valid       (o_np_valid),
      .o_drop_valid  (np_drop_valid),
      .o_answer_valid(o_ans_valid),
      .o_data        (np_head),
      .i_pop         (np_pop_any),
      .o_count       (np_count)
  );

  always_comb begin
    o_np_desc              = np_head;
    o_ans_desc             = np_head;
    o_ans_desc.answer_only = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_release_r <= 1'b0;
    end else begin
      np_release_r <= np_pop_any;
    end
  end

  assign o_np_release = np_release_r;

  // COMPLETION QUEUE
  // An event makes every completion eligible, because the writes it waited for are dropped.
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic                   cpl_drop_valid;
  logic                   cpl_answer_valid;

  tnb_ord_queue #(
      .WIDTH    ($bits(cpl_desc_t)),
      .DEPTH    (CPL_DEPTH),
      .ARRIVAL_W(ARRIVAL_W)
  ) u_cpl_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_retire_ptr  (retire_ptr_r),
      .i_push        (i_cpld_valid),
      .i_data        (i_cpld_desc),
      .i_bypass      (i_cpld_desc.bypass),
      .i_push_answer (1'b0),
      .i_all_eligible(i_event),
      .i_mark_drop   (1'b0),
      .i_mark_answer (1'b0),
      .i_keep_head   (1'b0),
      .o_valid       (o_cpld_valid),
      .o_drop_valid  (cpl_drop_valid),
      .o_answer_valid(cpl_answer_valid),
      .o_data        (o_cpld_desc),
      .i_pop         (i_cpld_pop),
      .o_count       (cpl_count)
  );

  // OUTPUTS
  logic pld_settled;  // no trim or stale beat left

  assign pld_settled  = !trim_r && (stale_r == '0);
  assign o_idle       = (hdr_count == '0) && (np_count == '0) && (cpl_count == '0) && pld_settled;
  assign o_p_hdr_free = ROOM_W'(p_hdr_free_r);
  assign o_pld_free   = pld_free_r;
  assign o_pld_valid  = (prefetch_valid || ram_valid_r) && !stale_pop;
  assign o_pld_data   = prefetch_valid ? prefetch_data : ram_rdata;

  // The drop bit is set here on the output, and the Cpl queue is never marked
  logic unused_marks;

  assign unused_marks = ^{hdr_head.drop, cpl_drop_valid, cpl_answer_valid};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Committed TLPs still waiting for their header, with their beat counts
  logic [  BEATS_W-1:0] unpaired_beats_q  [P_PLD_DEPTH];
  logic [PLD_PTR_W-1:0] unpaired_wr_r;
  logic [PLD_PTR_W-1:0] unpaired_rd_r;
  logic [PLD_PTR_W-1:0] commit_beats;
  logic [  BEATS_W-1:0] paired_beats;
  logic                 unpaired_empty;

  // Beats described by pushed headers and not yet popped, and committed beats whose header has not
  // been pushed
  logic [PLD_PTR_W-1:0] described_beats_r;
  logic [PLD_PTR_W-1:0] unpaired_beats_r;

  assign commit_beats = pld_wr_ptr_inc - pld_commit_ptr_r;
  assign unpaired_empty = (unpaired_wr_r == unpaired_rd_r);
  assign paired_beats = unpaired_empty ? BEATS_W'(commit_beats)
                                       : unpaired_beats_q[unpaired_rd_r[P_PLD_PTR_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (i_pld_valid && i_pld_commit) begin
      unpaired_beats_q[unpaired_wr_r[P_PLD_PTR_W-1:0]] <= BEATS_W'(commit_beats);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unpaired_wr_r     <= '0;
      unpaired_rd_r     <= '0;
      described_beats_r <= '0;
      unpaired_beats_r  <= '0;
    end else begin
      unpaired_wr_r <= unpaired_wr_r + PLD_PTR_W'(i_pld_valid && i_pld_commit);
      unpaired_rd_r <= unpaired_rd_r + PLD_PTR_W'(i_p_hdr_valid);
      described_beats_r <= described_beats_r
          + (i_p_hdr_valid ? PLD_PTR_W'(i_p_hdr.beats) : '0) - PLD_PTR_W'(i_pld_pop)
          - (trim_r ? PLD_PTR_W'(pld_commit_ptr_r - trim_end_r) : '0);
      unpaired_beats_r <= unpaired_beats_r + (i_pld_valid && i_pld_commit ? commit_beats : '0)
          - (i_p_hdr_valid ? PLD_PTR_W'(i_p_hdr.beats) : '0);
    end
  end

  // Writer
  a_commit_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_commit |-> i_pld_valid);

  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_abort |-> !i_pld_valid);

  a_pld_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_valid |-> pld_free_r != '0);

  a_hdr_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p_hdr_valid |-> hdr_free_r != '0);

  a_commit_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pld_valid && i_pld_commit |-> commit_beats <= PLD_PTR_W'(MAX_PAYLOAD_BEATS));

  a_hdr_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p_hdr_valid |-> !unpaired_empty || (i_pld_valid && i_pld_commit));

  a_hdr_beats_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p_hdr_valid |-> i_p_hdr.beats == paired_beats);

  a_hdr_beats_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p_hdr_valid |-> i_p_hdr.beats != '0 && i_p_hdr.beats <= BEATS_W'(MAX_PAYLOAD_BEATS));

  // Reader
  a_p_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p_pop |-> o_p_valid);

  a_pld_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_pop |-> o_pld_valid);

  a_pld_pop_described :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pld_pop |-> described_beats_r != '0);

  // Pointers and counts
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PLD_PTR_W'(pld_rd_ptr_r - pld_pop_ptr_r) <= PLD_PTR_W'(pld_commit_ptr_r - pld_pop_ptr_r)
    && PLD_PTR_W'(pld_commit_ptr_r - pld_pop_ptr_r) <= PLD_PTR_W'(pld_wr_ptr_r - pld_pop_ptr_r)
    && PLD_PTR_W'(pld_wr_ptr_r - pld_pop_ptr_r) <= PLD_PTR_W'(P_PLD_DEPTH));

  a_prefetched_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PLD_PTR_W'(pld_rd_ptr_r - pld_pop_ptr_r) + PLD_PTR_W'(stale_r)
    == PLD_PTR_W'(prefetch_count) + PLD_PTR_W'(ram_valid_r));

  // Trim
  a_trim_within_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pld_trim |-> PLD_PTR_W'(i_pld_owed) <= PLD_PTR_W'(pld_commit_ptr_r - pld_pop_ptr_r));

  a_trim_end_within_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trim_r |-> PLD_PTR_W'(trim_end_r - pld_pop_ptr_r) <= PLD_PTR_W'(pld_commit_ptr_r - pld_pop_ptr_r));

  a_trim_pops_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trim_r && i_pld_pop |-> trim_end_r != pld_pop_ptr_r);

  a_trim_nothing_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pld_trim || trim_r |-> !i_pld_commit && !i_p_hdr_valid && unpaired_empty);

  a_stale_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r <= STALE_W'(PREFETCH_DEPTH));

  a_stale_all_owed_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stale_r != '0 |-> pld_rd_ptr_r == pld_commit_ptr_r);

  // A trim takes the same beats off both sides, because no header waits for its beats then
  a_described_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PLD_PTR_W'(described_beats_r + unpaired_beats_r)
    == PLD_PTR_W'(pld_commit_ptr_r - pld_pop_ptr_r));

  a_pld_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pld_free_r == PLD_PTR_W'(P_PLD_DEPTH) - PLD_PTR_W'(pld_wr_ptr_r - pld_pop_ptr_r));

  a_hdr_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_free_r == hdr_fifo_free && hdr_count + hdr_free_r == HDR_COUNT_W'(P_HDR_DEPTH)
    && (hdr_full == (hdr_free_r == '0)));

  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_valid_r |-> !prefetch_full && prefetch_free != '0);

  // Arrival numbers
  logic [ARRIVAL_W-1:0] unretired;

  assign unretired = arrival_r - retire_ptr_r;

  a_push_or_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_p_hdr_valid && i_p_drop));

  a_unretired_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unretired <= ARRIVAL_W'(UNRETIRED_MAX));

  a_retire_has_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_retire_r |-> pushed_valid);

  a_pushed_write_unretired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pushed_valid |-> !retired_r[pushed_number]
    && ARRIVAL_W'(pushed_number - retire_ptr_r) < unretired);

  a_pushed_within_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ARRIVAL_W'(pushed_count) <= unretired && !pushed_full && pushed_free != '0);

  a_next_number_unretired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retired_r[arrival_r]);

  a_header_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p_hdr_free_r == ((hdr_free_r < number_free_r) ? hdr_free_r : number_free_r));

  a_number_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ARRIVAL_W'(number_free_r) + unretired == ARRIVAL_W'(UNRETIRED_MAX));

  // Queues
  a_np_stamp_in_low_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid |-> i_np_desc[ARRIVAL_W-1:0] == ARRIVAL_W'(i_np_desc.stamp));

  a_cpl_stamp_in_low_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpld_valid |-> i_cpld_desc[ARRIVAL_W-1:0] == ARRIVAL_W'(i_cpld_desc.stamp));

  a_np_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid |-> np_count != NP_COUNT_W'(NP_DEPTH));

  a_cpl_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpld_valid |-> cpl_count != CPL_COUNT_W'(CPL_DEPTH));

  a_np_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_np_pop |-> o_np_valid);

  a_cpl_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpld_pop |-> o_cpld_valid);

  // Containment
  a_event_has_failed_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |-> i_src_fail || i_dst_fail);

  a_p_drop_within_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drop_left_r <= hdr_count && head_drop_r == (drop_left_r != '0));

  a_p_event_drops_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event |=> drop_left_r == hdr_count);

  a_ans_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ans_pop |-> o_ans_valid);

  a_np_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_np_pop, i_ans_pop, np_drop_pop}
  ));

  a_np_head_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_np_valid, o_ans_valid, np_drop_valid}
  ));

  a_np_shown_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_np_valid |-> !o_np_desc.answer_only);

  a_np_issued_head_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_np_head_issued |-> o_np_valid);

  a_np_release_follows_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_np_release == $past(
      np_pop_any
  ));

  a_cpl_never_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cpl_drop_valid && !cpl_answer_valid);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> !o_p_valid && !o_np_valid && !o_ans_valid && !np_drop_valid && !o_cpld_valid);

`endif

endmodule
