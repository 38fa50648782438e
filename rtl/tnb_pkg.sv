// Types, widths and encodings shared by every bridge unit.
package tnb_pkg;

  // STREAM
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_DW = DATA_W / 32;
  localparam int HDR_DW = 4;
  localparam int HDR_W = HDR_DW * 32;
  localparam int LENGTH_W = 10;
  localparam int MAX_PAYLOAD_DW = 64;  // MPS 256 is the largest supported
  localparam int MAX_PAYLOAD_BEATS = MAX_PAYLOAD_DW / BEAT_DW;
  localparam int BEATS_W = 3;  // payload beats 1..4 of a window write

  // FLOW CONTROL
  localparam int FC_HDR_W = 12;
  localparam int FC_DATA_W = 16;

  // WINDOWS AND TABLES
  localparam int WINDOWS = 2;
  localparam int SEGMENTS = 256;
  localparam int SEG_IDX_W = 8;
  localparam int SEG_SHIFT_MIN = 20;  // 1 MB
  localparam int SEG_BASE_W = 64 - SEG_SHIFT_MIN;  // stored base bits [63:20]
  localparam int RID_ENTRIES = 32;
  localparam int RID_IDX_W = 5;

  // BAR0 REGISTER SPACE
  localparam int BAR0_SHIFT = 14;  // 16 KB
  localparam int BAR0_DW_W = BAR0_SHIFT - 2;
  localparam int CFG_DW_W = 10;  // 4 KB configuration space

  // BAR0 BLOCKS (DW offsets of the block bases)
  localparam logic [BAR0_DW_W-1:0] BAR0_GENERAL_DW = 12'h000;  // 0x0000
  localparam logic [BAR0_DW_W-1:0] BAR0_SEG0_DW = 12'h400;  // 0x1000
  localparam logic [BAR0_DW_W-1:0] BAR0_SEG1_DW = 12'h600;  // 0x1800
  localparam logic [BAR0_DW_W-1:0] BAR0_RID_DW = 12'h800;  // 0x2000
  localparam logic [BAR0_DW_W-1:0] BAR0_CONT_DW = 12'h040;  // 0x0100
  localparam logic [BAR0_DW_W-1:0] BAR0_MSG_DW = 12'h080;  // 0x0200
  localparam logic [BAR0_DW_W-1:0] BAR0_PEER_DB_DW = 12'h084;  // 0x0210
  localparam logic [BAR0_DW_W-1:0] BAR0_PEER_SPAD_DW = 12'h0A0;  // 0x0280
  localparam logic [BAR0_DW_W-1:0] BAR0_MSIX_DW = 12'hC00;  // 0x3000
  localparam logic [BAR0_DW_W-1:0] BAR0_PBA_DW = 12'hE00;  // 0x3800

  // QUEUE SIZES
  localparam int P_HDR_DEPTH = 32;
  localparam int P_PLD_DEPTH = 128;
  localparam int P_PLD_PTR_W = 7;
  localparam int LOCAL_CPL_DEPTH = 32;
  localparam int GRANT_W = 6;  // counts 0..32
  localparam int NP_DEPTH = 32;
  localparam int CPL_DEPTH = 128;  // one descriptor per tag

  // READS
  localparam int TAGS = 128;
  localparam int TAG_W = 7;
  localparam int SHORT_TAGS = 32;  // far side with Extended Tag off
  localparam int SLOT_LINES = 8;  // 512-byte buffer slot of one tag
  localparam int LINES = TAGS * SLOT_LINES;  // 64-byte completion buffer lines
  localparam int LINE_W = 10;
  localparam int BANKS = 4;
  localparam int BANK_LINES = LINES / BANKS;
  localparam int WHEEL_SLOTS = 16;
  localparam int WHEEL_W = 4;
  localparam int TIMEOUT_US_W = 16;
  localparam int TIMEOUT_US_MAX = 50_000;
  localparam int ARRIVAL_W = 7;  // posted arrival numbers, at most 63 unretired
  localparam int COST_W = 7;  // TX beats of one read's answer, at most 96
  localparam int COST_LIMIT = 900;  // answer beats held in all-ones mode

  // CONTAINMENT
  localparam int US_CYCLES = 575;  // clock cycles per microsecond
  localparam int FUNC_RESET_CYCLES = 16;  // function reset of Initiate FLR or stall
  localparam int CONT_WRITE_LAG = 5;  // RX last beat of a BAR0 write to its pulse at tnb_cont
  localparam int STALL_US_W = 16;

  typedef enum logic [2:0] {
    EVENT_NONE      = 3'd0,
    EVENT_LINK_DOWN = 3'd1,
    EVENT_HOT_RESET = 3'd2,
    EVENT_FLR       = 3'd3,
    EVENT_INIT_FLR  = 3'd4,
    EVENT_STALL     = 3'd5
  } event_e;

  // MESSAGES
  localparam int DOORBELLS = 32;
  localparam int SCRATCHPADS = 16;
  localparam int VECTORS = 32;
  localparam int VECTOR_W = 5;

  // SIDES
  localparam logic SIDE_A = 1'b0;
  localparam logic SIDE_B = 1'b1;

  // TLP FORMAT AND TYPE
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;
  localparam logic [2:0] FMT_PREFIX = 3'b100;

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCK = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCK = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;  // type 10rrr

  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CA = 3'b100;

  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  // Header DW0, common to every TLP
  typedef struct packed {
    logic [2:0] fmt;
    logic [4:0] kind;
    logic       tag9;
    logic [2:0] tc;
    logic       tag8;
    logic       ido;
    logic       ln;
    logic       th;
    logic       td;
    logic       ep;
    logic       ro;
    logic       ns;
    logic [1:0] at;
    logic [9:0] length;
  } tlp_dw0_t;

  // Header DW1 of a request
  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } tlp_req_dw1_t;

  // Header DW1 of a completion
  typedef struct packed {
    logic [15:0] completer_id;
    logic [2:0]  status;
    logic        bcm;
    logic [11:0] byte_count;
  } tlp_cpl_dw1_t;

  // Header DW2 of a completion
  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        reserved;
    logic [6:0]  lower_address;
  } tlp_cpl_dw2_t;

  // Header DW2 of a configuration request
  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] device;
    logic [2:0] function_number;
    logic [3:0] reserved_hi;
    logic [9:0] register_dw;  // extended and base register number
    logic [1:0] reserved_lo;
  } tlp_cfg_dw2_t;

  // Header as on the stream, DW0 in the low 32 bits
  typedef logic [HDR_DW-1:0][31:0] tlp_hdr_t;

  // CREDIT CLASSES
  typedef enum logic [1:0] {
    FC_P   = 2'd0,
    FC_NP  = 2'd1,
    FC_CPL = 2'd2
  } fc_class_e;

  localparam int FC_CLASSES = 3;

  // ERROR CAUSES, as logged in ERR_CAUSE
  typedef enum logic [3:0] {
    CAUSE_NONE           = 4'd0,
    CAUSE_MALFORMED      = 4'd1,
    CAUSE_UNSUPPORTED    = 4'd2,
    CAUSE_NO_BAR         = 4'd3,
    CAUSE_MEM_DISABLED   = 4'd4,
    CAUSE_RID_MISS       = 4'd5,
    CAUSE_INVALID_SEG    = 4'd6,
    CAUSE_BAR0_LENGTH    = 4'd7,
    CAUSE_POISONED       = 4'd8,
    CAUSE_UNEXPECTED_CPL = 4'd9,
    CAUSE_MASTER_OFF     = 4'd10,
    CAUSE_BAD_FUNCTION   = 4'd11,
    CAUSE_WINDOW_READ    = 4'd12
  } cause_e;

  // LOCAL OPERATIONS, rx to cfg
  typedef enum logic [2:0] {
    LOC_CFG_READ   = 3'd0,
    LOC_CFG_WRITE  = 3'd1,
    LOC_BAR0_READ  = 3'd2,
    LOC_BAR0_WRITE = 3'd3,
    LOC_REFUSE     = 3'd4,  // answered or dropped with a cause
    LOC_CPL        = 3'd5,  // completion received with no reader
    LOC_MESSAGE    = 3'd6   // message consumed
  } loc_op_e;

  // Request for cfg, one per TLP that is not forwarded
  typedef struct packed {
    loc_op_e     op;
    cause_e      cause;       // LOC_REFUSE and LOC_CPL
    logic        non_posted;  // a completion must be returned
    logic        abort;       // LOC_REFUSE answered with CA instead of UR
    tlp_hdr_t    hdr;         // header as received
    logic [1:0]  dw_valid;    // DWs of the access, from length
    logic [63:0] data;        // write data, or table read data
    logic [1:0]  table_hit;   // per DW, data holds the table read
  } loc_req_t;

  // Posted write for the P queue, after translation
  typedef struct packed {
    logic                drop;      // flushed by containment, set by ord on its output
    logic                marker;    // peer write, BAR0 DW offset in address bits 13:2
    logic [63:2]         address;
    logic [LENGTH_W-1:0] length;    // DWs, 1..64
    logic [3:0]          first_be;
    logic [3:0]          last_be;
    logic [2:0]          tc;
    logic                ido;
    logic                ro;
    logic                ns;
    logic                ep;
    logic [BEATS_W-1:0]  beats;     // payload beats, 1..4
  } p_desc_t;

  // Read for the NP queue, after translation
  typedef struct packed {
    logic                 answer_only;   // answered with the synthesized response, never issued
    logic [63:2]          address;       // translated
    logic [LENGTH_W-1:0]  length;        // DWs, 0 means 1024
    logic [3:0]           first_be;
    logic [3:0]           last_be;
    logic [2:0]           tc;
    logic                 ido;
    logic                 ro;
    logic                 ns;
    logic [15:0]          requester_id;  // as received
    logic [9:0]           tag;           // as received
    logic [COST_W-1:0]    cost;          // TX beats of its answer
    logic [ARRIVAL_W-1:0] stamp;         // posted writes received before it
  } np_desc_t;

  // Piece handed to the tag tracker when the egress takes the ready tag for it
  typedef struct packed {
    logic              first;         // first piece of its read
    logic              last;          // last piece of its read
    logic [11:2]       piece_dw;      // address of the piece's first DW, bits 11:2
    logic [7:0]        piece_dws;     // DWs of the piece, 1..128
    logic [6:0]        piece_la;      // first byte the piece expects, bits 6:0
    logic [9:0]        piece_bytes;   // bytes the piece expects, 1..512
    logic [15:0]       requester_id;  // of the read, valid with first
    logic [9:0]        tag;
    logic [2:0]        tc;
    logic              ido;
    logic              ro;
    logic              ns;
    logic [11:0]       read_addr;     // first byte of the read, bits 11:0
    logic [12:0]       read_bytes;    // byte count of the read, 1..4096
    logic [COST_W-1:0] cost;          // TX beats of the read's answer, valid with first
  } npt_issue_t;

  typedef enum logic [1:0] {
    ANSWER_DATA  = 2'd0,  // real data from the buffer
    ANSWER_UR    = 2'd1,  // one Cpl with status UR
    ANSWER_CA    = 2'd2,  // one Cpl with status CA
    ANSWER_SYNTH = 2'd3   // timeout, CA or all-ones data by register
  } answer_e;

  // Answer descriptor in the Cpl queue of the opposite direction
  typedef struct packed {
    logic [TAG_W-1:0]     head_tag;  // tag of the read's first piece
    answer_e              kind;
    logic                 poisoned;
    logic                 bypass;    // Relaxed Ordering or not data from the far side
    logic [ARRIVAL_W-1:0] stamp;     // stamp of the read's last far completion
  } cpl_desc_t;

  // Local TLP of at most one payload beat for the egress
  typedef struct packed {
    tlp_hdr_t    hdr;   // complete header, DW0 in the low bits
    logic [63:0] data;  // payload DW0 and DW1
  } loc_tlp_t;

  // Configuration state that other units follow
  typedef struct packed {
    logic [63:BAR0_SHIFT] bar0_base;
    logic [63:0]          bar2_base;      // window 0, low bits zero
    logic [63:0]          bar4_base;      // window 1, low bits zero
    logic                 mem_enable;
    logic                 master_enable;
    logic [2:0]           mps;            // Device Control encoding
    logic [2:0]           mrrs;
    logic                 ext_tag;
    logic                 ro_enable;
    logic                 ns_enable;
    logic [15:0]          id;             // {bus, device, function 0}
    logic                 msix_enable;
    logic                 msix_mask;      // Function Mask
  } cfg_state_t;

  // HEADER FIELD HELPERS
  function automatic logic fmt_has_data(input logic [2:0] fmt);
    return fmt inside {FMT_3DW_DATA, FMT_4DW_DATA};
  endfunction

  function automatic logic fmt_is_4dw(input logic [2:0] fmt);
    return fmt inside {FMT_4DW, FMT_4DW_DATA};
  endfunction

  // Payload beats for a DW length, length 0 meaning 1024
  function automatic logic [6:0] length_beats(input logic [LENGTH_W-1:0] length);
    logic [LENGTH_W:0] full;
    full = (length == '0) ? 11'd1024 : {1'b0, length};
    return 7'((full + 11'(BEAT_DW - 1)) >> 4);
  endfunction

  // Bytes of a read piece for an MRRS code, codes above 512 B act as 512 B
  function automatic logic [9:0] piece_bytes_max(input logic [2:0] code);
    return (code == 3'd0) ? 10'd128 : (code == 3'd1) ? 10'd256 : 10'd512;
  endfunction

  // Bytes of payload for an MPS or MRRS code, codes above 256 B act as 256 B
  function automatic logic [8:0] mps_bytes(input logic [2:0] code);
    return (code == 3'd0) ? 9'd128 : 9'd256;
  endfunction

endpackage
