// Types and helpers shared by the emission units of the tag tracker.
package tnb_npt_pkg;
  import tnb_pkg::*;

  // SIZES
  localparam int LANE_W = $clog2(BEAT_DW);
  localparam int SLOT_W = $clog2(SLOT_LINES);
  localparam int ADDR_W = 13;  // byte address in the 4 KB page, with the end of a read at 4096
  localparam int SLOT_COUNT_W = 3;  // lines or beats of one completion, 1..4
  localparam int HEADS = 16;  // answers taken whose head tag is not yet released
  localparam int RING_W = $clog2(HEADS);

  // TYPES
  // Tag fields keep the width of the full size. A unit built with fewer tags leaves their
  // upper bits at zero.

  // Read fields kept per tag, meaningful for the first piece of a read
  typedef struct packed {
    logic [15:0] requester_id;
    logic [9:0]  tag;
    logic [2:0]  tc;
    logic        ido;
    logic        ro;
    logic        ns;
    logic [11:0] read_addr;
    logic [12:0] read_bytes;
  } context_t;

  // Answer being split into completions
  typedef struct packed {
    logic              from_buffer;     // data read from the buffer
    logic              has_data;        // CplD, from the buffer or all ones
    logic              ep;
    logic [2:0]        status;
    logic              mps256;
    logic [15:0]       completer_id;
    logic [15:0]       requester_id;
    logic [9:0]        tag;
    logic [2:0]        tc;
    logic              ido;
    logic              ro;
    logic              ns;
    logic [TAG_W-1:0]  head_tag;
    logic [SLOT_W-1:0] head_last_line;  // last line of the first piece in its slot
    logic [TAG_W-1:0]  head_next;       // tag of the second piece
    logic [ADDR_W-1:0] end_addr;        // byte after the read
    logic [ADDR_W-1:0] last_addr;       // last byte of the read
    logic              answer_only;
    logic              gen;             // answer generation of the head tag at the take
    logic [RING_W-1:0] slot;            // head ring slot
  } read_t;

  // Payload plan of one completion for the data side
  typedef struct packed {
    logic                    buffer;          // payload read from the buffer
    logic                    data;            // completion with payload
    logic [SLOT_COUNT_W-1:0] count;           // lines read, or beats of all-ones data
    logic                    flush;           // the last beat needs a slot of its own
    logic                    start;           // first completion of the read
    logic                    last;            // last completion of the read
    logic [TAG_W-1:0]        head_tag;
    logic [SLOT_W-1:0]       head_last_line;
    logic [TAG_W-1:0]        head_next;
    logic [SLOT_W-1:0]       line;            // first line of the read in its slot
    logic [LANE_W-1:0]       shift;           // lane of the read's first DW
    logic                    answer_only;
    logic                    gen;
    logic [RING_W-1:0]       slot;
  } seq_cmd_t;

  typedef struct packed {
    logic [2:0][31:0]   hdr;          // DW0 in the low bits
    logic [BEATS_W-1:0] beats;
    logic [BEAT_DW-1:0] last_dw;
    logic               first;        // first completion of its answer
    logic               answer_only;
    logic               gen;
    logic [RING_W-1:0]  slot;
    logic [TAG_W-1:0]   head_tag;
  } hdr_entry_t;

  // Answer-only read, with the fields its synthesized response needs
  typedef struct packed {
    context_t          read;
    logic [COST_W-1:0] cost;
  } ans_t;

  // Bytes below the first enabled byte, and above the last one (0 when none is enabled)
  function automatic logic [1:0] skip_below(input logic [2:0] be_low);
    return be_low[0] ? 2'd0 : be_low[1] ? 2'd1 : be_low[2] ? 2'd2 : 2'd3;
  endfunction

  function automatic logic [1:0] skip_above(input logic [3:0] be);
    return be[3] ? 2'd0 : be[2] ? 2'd1 : be[1] ? 2'd2 : be[0] ? 2'd3 : 2'd0;
  endfunction

  function automatic logic [1:0] first_byte(input logic [3:0] be);
    return (be == 4'h0) ? 2'd0 : skip_below(be[2:0]);
  endfunction

  // Bytes of a read from its Length and byte enables
  function automatic logic [12:0] read_bytes(input logic [LENGTH_W-1:0] length,
                                             input logic [3:0] first_be, input logic [3:0] last_be);
    logic [10:0] dws;
    logic [ 3:0] end_be;
    dws = (length == '0) ? 11'd1024 : {1'b0, length};
    end_be = (length == LENGTH_W'(1)) ? first_be : last_be;
    return {dws, 2'b00} - 13'(skip_below(first_be[2:0])) - 13'(skip_above(end_be));
  endfunction

  // An answer taken under an older generation of its read was recalled since. The caller
  // looks up the generation of the head tag, because the tag count is a parameter of the unit.
  function automatic logic stale(input logic head_gen, input logic answer_only, input logic gen);
    return !answer_only && (gen != head_gen);
  endfunction

endpackage
