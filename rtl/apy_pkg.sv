// Shared parameters, structs and codes of Apiary-NTT
package apy_pkg;

  // Fixed sizes
  localparam int unsigned RINGS = 8;
  localparam int unsigned MAX_CORES = 16;
  localparam int unsigned SLOTS = 3;
  localparam int unsigned MAX_LOG2N = 12;
  localparam int unsigned MIN_LOG2N = 6;
  localparam int unsigned MAX_N = 4096;
  localparam int unsigned SPAD_BANKS = 8;
  localparam int unsigned SPAD_ROWS = 768;
  localparam int unsigned SPAD_ROW_W = $clog2(SPAD_ROWS);
  localparam int unsigned KEY_BANKS = 16;
  localparam int unsigned KEY_LINES_PER_BANK = 256;
  localparam int unsigned KEY_LINES = KEY_BANKS * KEY_LINES_PER_BANK;
  localparam int unsigned KEY_LINE_W = $clog2(KEY_LINES);
  localparam int unsigned PROG_MAX = 256;
  localparam int unsigned IQ_DEPTH = 16;
  localparam int unsigned SEED_ENTRIES = 64;
  localparam int unsigned SEED_BEATS = 16;

  // Widths
  localparam int unsigned COEF_W = 32;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned CTX_W = 8;
  localparam int unsigned BEAT_COUNT_W = 10;
  localparam int unsigned CYCLE_W = 32;

  // Fixed latencies
  localparam int unsigned LANE_LATENCY = 9;
  localparam int unsigned SPAD_RD_LATENCY = 2;
  localparam int unsigned TWID_LATENCY = 10;

  // Network buffer depths
  localparam int unsigned NOC_IN_DEPTH = 4;
  localparam int unsigned BANK_RX_DEPTH = 4;
  localparam int unsigned CORE_TGT_RX_DEPTH = 32;
  localparam int unsigned CORE_INIT_RX_DEPTH = 8;
  localparam int unsigned DMA_INIT_RX_DEPTH = 8;
  localparam int unsigned LANDING_CREDITS = CORE_TGT_RX_DEPTH;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4150_4e54;
  // Release 1.0, major version in the upper nibble and minor in the lower
  localparam logic [7:0] VERSION = 8'h10;

  // Job status codes
  typedef enum logic [7:0] {
    STATUS_OK         = 8'h00,
    STATUS_ILLEGAL    = 8'h01,
    STATUS_DESC_ERROR = 8'h02,
    STATUS_BUS_ERROR  = 8'h03,
    STATUS_ABORTED    = 8'h04
  } status_e;

  // Opcodes
  typedef enum logic [7:0] {
    OP_NTT      = 8'h01,
    OP_INTT     = 8'h02,
    OP_PMUL     = 8'h03,
    OP_PADD     = 8'h04,
    OP_PSUB     = 8'h05,
    OP_BASEMUL  = 8'h06,
    OP_HLOAD    = 8'h10,
    OP_HSTORE   = 8'h11,
    OP_KLOAD    = 8'h12,
    OP_KSTORE   = 8'h13,
    OP_KEYLOAD  = 8'h14,
    OP_KEYSTORE = 8'h15
  } opcode_e;

  // Instruction word
  typedef struct packed {
    logic [31:0] offset;
    logic [3:0]  reserved;
    logic [11:0] line;
    logic [1:0]  buffer;
    logic [1:0]  slot_b;
    logic [1:0]  slot_a;
    logic [1:0]  slot_d;
    logic [7:0]  opcode;
  } instr_t;

  // Descriptor, 64 bytes, two beats
  typedef struct packed {
    logic [63:0] buf2_addr;
    logic [63:0] buf1_addr;
    logic [63:0] buf0_addr;
    logic [63:0] seed_addr;
    logic [31:0] reserved7;
    logic [31:0] scale;
    logic [31:0] qinv;
    logic [31:0] q;
    logic [63:0] prog_addr;
    logic [6:0]  reserved1c;
    logic [8:0]  prog_len;
    logic [3:0]  reserved1b;
    logic [3:0]  layers;
    logic [3:0]  reserved1a;
    logic [3:0]  log2n;
    logic [31:0] job_tag;
  } desc_t;

  // Completion record, 32 bytes, one beat
  typedef struct packed {
    logic [95:0] reserved;
    logic [31:0] cycles;
    logic        fault_line_valid;
    logic [18:0] reserved3;
    logic [11:0] fault_line;
    logic [15:0] reserved2;
    logic [15:0] fault_count;
    logic        phase;
    logic [6:0]  reserved1;
    logic [7:0]  core;
    logic [7:0]  instr_index;
    logic [7:0]  status;
    logic [31:0] job_tag;
  } compl_t;

  // Job as handed from dispatcher to core
  typedef struct packed {
    logic [31:0]      job_tag;
    logic [3:0]       log2n;
    logic [3:0]       layers;
    logic [8:0]       prog_len;
    logic [63:0]      prog_addr;
    logic [31:0]      q;
    logic [31:0]      qinv;
    logic [31:0]      scale;
    logic [63:0]      seed_addr;
    logic [2:0][63:0] buf_addr;
    logic [7:0]       ctx;
    logic [2:0]       ring;
    logic             job_id;
  } job_t;

  // Job end as reported by a core
  typedef struct packed {
    logic [31:0] job_tag;
    logic [2:0]  ring;
    logic        job_id;
    logic [7:0]  status;
    logic [7:0]  instr_index;
    logic [15:0] fault_count;
    logic        fault_line_valid;
    logic [11:0] fault_line;
    logic [31:0] cycles;
  } job_end_t;

  // Core state seen by the dispatcher and the registers
  typedef struct packed {
    logic       current_valid;
    logic       current_job_id;
    logic [2:0] current_ring;
    logic [7:0] current_ctx;
    logic       pending_valid;
    logic       pending_job_id;
    logic [2:0] pending_ring;
    logic [7:0] pending_ctx;
  } core_state_t;

  // Lane modes
  typedef enum logic [2:0] {
    MODE_CT    = 3'd0,
    MODE_GS    = 3'd1,
    MODE_PMUL  = 3'd2,
    MODE_PADD  = 3'd3,
    MODE_PSUB  = 3'd4,
    MODE_SCALE = 3'd5,
    MODE_MAC2  = 3'd6
  } lane_mode_e;

  typedef struct packed {
    lane_mode_e  mode;
    logic        first;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] w;
  } lane_in_t;

  typedef struct packed {
    logic [31:0] x;
    logic [31:0] y;
  } lane_out_t;

  // DMA commands from a core
  typedef enum logic [2:0] {
    DMA_HLOAD    = 3'd0,
    DMA_HSTORE   = 3'd1,
    DMA_KEYLOAD  = 3'd2,
    DMA_KEYSTORE = 3'd3,
    DMA_PROG     = 3'd4,
    DMA_SEED     = 3'd5
  } dma_op_e;

  typedef struct packed {
    dma_op_e                 op;
    logic                    job_id;
    logic [3:0]              tag;
    logic [63:0]             host_addr;
    logic [BEAT_COUNT_W-1:0] beats;
    logic [15:0]             local_addr;
    logic [7:0]              ctx;
  } dma_cmd_t;

  // Dispatcher control port of the DMA. Tags 0 to 3 are descriptor reads and
  // 4 to 7 completion writes.
  localparam int unsigned CTL_TAG_W = 3;

  typedef struct packed {
    logic                 write;
    logic [CTL_TAG_W-1:0] tag;
    logic [63:0]          host_addr;
    logic [1:0]           beats;
    logic [255:0]         data;
  } ctl_cmd_t;

  typedef struct packed {
    logic [CTL_TAG_W-1:0] tag;
    logic                 error;
    logic                 last;
    logic [255:0]         data;
  } ctl_rsp_t;

  // Sequencer to compute pipeline
  typedef struct packed {
    opcode_e    op;
    logic [1:0] slot_d;
    logic [1:0] slot_a;
    logic [1:0] slot_b;
    logic [3:0] tag;
  } exec_cmd_t;

  // Sequencer to key port (KLOAD, KSTORE)
  typedef struct packed {
    logic        store;
    logic [1:0]  slot;
    logic [11:0] line;
    logic [3:0]  tag;
  } key_cmd_t;

  // Completion of a key, DMA or compute command back to the sequencer
  typedef struct packed {
    logic [3:0]  tag;
    logic        job_id;
    logic        error;
    logic [15:0] fault_count;
    logic        fault_line_valid;
    logic [11:0] fault_line;
  } cmd_done_t;

  // Network nodes
  typedef enum logic [1:0] {
    NODE_BANK = 2'd0,
    NODE_CORE = 2'd1,
    NODE_DMA  = 2'd2
  } node_kind_e;

  typedef struct packed {
    node_kind_e kind;
    logic [3:0] index;
  } node_t;

  typedef enum logic [3:0] {
    FLIT_KEY_RD       = 4'h0,
    FLIT_KEY_WR       = 4'h1,
    FLIT_SPAD_WR      = 4'h2,
    FLIT_SPAD_RD      = 4'h3,
    FLIT_SEED_WR      = 4'h4,
    FLIT_PROG_WR      = 4'h5,
    FLIT_NOTICE       = 4'h6,
    FLIT_KEY_RD_DATA  = 4'h8,
    FLIT_KEY_WR_ACK   = 4'h9,
    FLIT_SPAD_RD_DATA = 4'ha
  } flit_type_e;

  typedef struct packed {
    node_t       src;
    node_t       dst;
    flit_type_e  ftype;
    logic [7:0]  ctx;
    logic        job_id;
    logic [3:0]  tag;
    logic [15:0] addr;
    logic        fault;
    logic        last;
  } flit_hdr_t;

  typedef struct packed {
    flit_hdr_t    hdr;
    logic [255:0] data;
  } flit_t;

  // Notice payload in the data field of a FLIT_NOTICE
  typedef struct packed {
    logic [225:0] reserved;
    logic         fault_line_valid;
    logic [11:0]  fault_line;
    logic [15:0]  fault_count;
    logic         error;
  } notice_t;

  // Node helpers
  function automatic node_t bank_node(input logic [3:0] index);
    return '{kind: NODE_BANK, index: index};
  endfunction

  function automatic node_t core_node(input logic [3:0] index);
    return '{kind: NODE_CORE, index: index};
  endfunction

  function automatic node_t dma_node();
    return '{kind: NODE_DMA, index: 4'd0};
  endfunction

  // Two-flit packets
  function automatic logic is_two_flit(input flit_type_e ftype);
    return (ftype == FLIT_KEY_WR) || (ftype == FLIT_KEY_RD_DATA);
  endfunction

endpackage
