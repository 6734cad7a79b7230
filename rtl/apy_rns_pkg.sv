// Shared parameters, structs and codes of Apiary-RNS
package apy_rns_pkg;

  // Fixed sizes
  localparam int unsigned TILE_WORDS = 64;
  localparam int unsigned TILE_BEATS = 8;
  localparam int unsigned BEAT_WORDS = 8;
  localparam int unsigned MAX_TILES = 1024;
  localparam int unsigned MAX_SOURCES = 32;
  localparam int unsigned MAX_TARGETS = 64;
  localparam int unsigned MAX_DIGITS = 16;
  localparam int unsigned MAX_LIMBS = 64;
  localparam int unsigned MAX_OPERANDS = 2;
  localparam int unsigned MAX_TERMS = 32;
  localparam int unsigned TILE_BLOCKS = 64;
  localparam int unsigned KEY_TILES = 16;
  localparam int unsigned OUT_BLOCKS = 8;
  localparam int unsigned TABLE_SLOTS = 2;
  localparam int unsigned JOBS = 4;
  localparam int unsigned READ_BURSTS = 16;
  localparam int unsigned WRITE_BURSTS = 16;

  // A table holds its records two to a row, then T rows per target of
  // the BCONV matrix at most (S = 32, T = 64: 48 + 256 rows)
  localparam int unsigned RECORD_WORDS = 4;
  localparam int unsigned TABLE_ROWS = 304;

  // Widths
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned BLOCK_W = $clog2(TILE_BLOCKS);
  localparam int unsigned KEY_TILE_W = $clog2(KEY_TILES);
  localparam int unsigned BEAT_INDEX_W = $clog2(TILE_BEATS);
  localparam int unsigned TABLE_ROW_W = $clog2(TABLE_ROWS);
  localparam int unsigned RECORD_W = $clog2(MAX_SOURCES + MAX_TARGETS);
  localparam int unsigned TERMS_W = $clog2(MAX_TERMS + 1);
  localparam int unsigned TILES_W = $clog2(MAX_TILES + 1);
  localparam int unsigned LIMBS_W = $clog2(MAX_LIMBS + 1);
  localparam int unsigned SOURCES_W = $clog2(MAX_SOURCES + 1);

  // Identification: "APRS", release 1.0
  localparam logic [31:0] RNS_ID_VALUE = 32'h4150_5253;
  localparam logic [7:0] RNS_VERSION = 8'h10;

  // Status code beside the engine's own (apy_pkg::status_e)
  localparam logic [7:0] STATUS_TABLE_ERROR = 8'h05;

  // Operations
  typedef enum logic [3:0] {
    OP_BCONV   = 4'd1,
    OP_KSIP    = 4'd2,
    OP_LINCOMB = 4'd3
  } rns_op_e;

  // Descriptor word 1
  typedef struct packed {
    logic [2:0]  reserved;
    logic [6:0]  limbs;
    logic [5:0]  terms;
    logic [10:0] tiles;
    logic        fence;
    logic [3:0]  op;
  } rns_control_t;

  // Operand group: limb m of polynomial j is at base + j * poly_stride + m * limb_stride
  typedef struct packed {
    logic [31:0] poly_stride;
    logic [31:0] limb_stride;
    logic [63:0] base;
  } rns_group_t;

  localparam int unsigned GROUPS = 3;
  localparam int unsigned GROUP_IN = 0;
  localparam int unsigned GROUP_KEY = 1;
  localparam int unsigned GROUP_OUT = 2;

  // Descriptor, 64 bytes, two beats
  typedef struct packed {
    rns_group_t [GROUPS-1:0] group;
    logic [63:0]             table_addr;
    rns_control_t            control;
    logic [31:0]             job_tag;
  } rns_desc_t;

  // Table check of one slot, control to table store
  typedef struct packed {
    logic                 slot;
    rns_op_e              op;
    logic [SOURCES_W-1:0] terms;
    logic [LIMBS_W-1:0]   limbs;
  } rns_table_check_t;

  // Table read, control to DMA: one burst of one to eight beats into a slot
  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic                   slot;
    logic [TABLE_ROW_W-1:0] row;
    logic [2:0]             beats_minus_one;
    logic                   last;
    logic [63:8]            host_addr;
  } rns_table_req_t;

  // Data read, control to DMA: one tile of eight beats, unit_last on the last read of a unit
  typedef enum logic {
    READ_TILE = 1'b0,
    READ_KEY  = 1'b1
  } rns_read_dest_e;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    rns_read_dest_e     dest;
    logic [BLOCK_W-1:0] block;
    logic               unit_last;
    logic [63:8]        host_addr;
  } rns_read_req_t;

  // Write request, control to DMA: the next output block, or the end of a job's writes
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             end_marker;
    logic [63:8]      host_addr;
  } rns_write_req_t;

  // Event of one job, DMA or MAC array to control
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             error;
  } rns_job_event_t;

  // Landing beats, DMA to tile buffer, key FIFO and table store. A drained
  // request lands as one beat with write low and last high.
  typedef struct packed {
    logic                    write;
    logic                    last;
    logic [BLOCK_W-1:0]      block;
    logic [BEAT_INDEX_W-1:0] beat;
    logic [apy_pkg::BEAT_W-1:0]       data;
  } rns_tile_land_t;

  typedef struct packed {
    logic                    write;
    logic                    last;
    logic [BEAT_INDEX_W-1:0] beat;
    logic [apy_pkg::BEAT_W-1:0]       data;
  } rns_key_land_t;

  typedef struct packed {
    logic                   slot;
    logic [TABLE_ROW_W-1:0] row;
    logic [apy_pkg::BEAT_W-1:0]      data;
  } rns_table_land_t;

  // Where the B operand of a block operation comes from
  typedef enum logic [1:0] {
    B_RECORD = 2'd0,
    B_MATRIX = 2'd1,
    B_KEY    = 2'd2
  } rns_b_source_e;

  // Block operation, control to MAC array. Term k reads tile block
  // block + k (mod 64). B_RECORD takes word 2 + k of the record, B_MATRIX word
  // k mod 8 of table row matrix_row + k / 8, and B_KEY the next key tile.
  typedef struct packed {
    logic [JOB_W-1:0]       job;
    logic                   end_marker;
    logic                   slot;
    logic [BLOCK_W-1:0]     block;
    logic [TERMS_W-1:0]     terms;
    rns_b_source_e          b_source;
    logic [RECORD_W-1:0]    record;
    logic [TABLE_ROW_W-1:0] matrix_row;
    logic                   writeback;
    logic                   after_writeback;
    logic                   release_blocks;
  } rns_op_t;

  // Rows of a table: records two to a row, then for BCONV ceil(S / 8) rows per target
  function automatic logic [TABLE_ROW_W-1:0] record_rows(input logic [RECORD_W:0] records);
    return TABLE_ROW_W'((TABLE_ROW_W'(records) + TABLE_ROW_W'(1)) >> 1);
  endfunction

  function automatic logic [TABLE_ROW_W-1:0] matrix_rows_per_target(
      input logic [SOURCES_W-1:0] sources);
    return TABLE_ROW_W'((TABLE_ROW_W'(sources) + TABLE_ROW_W'(7)) >> 3);
  endfunction

endpackage
