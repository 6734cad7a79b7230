// Sizes, slot record and helpers shared by the DMA's submodules
package apy_dma_pkg;

  // Tracking slots, one per burst in flight, index = AXI ID
  localparam int unsigned BURST_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(BURST_SLOTS);
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BURST_LEN_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned BURST_BEAT_W = $clog2(MAX_BURST_BEATS);

  // Beat buffers, rows {slot, beat}
  localparam int unsigned BUFFER_ROWS = BURST_SLOTS * MAX_BURST_BEATS;
  localparam int unsigned BUFFER_ROW_W = $clog2(BUFFER_ROWS);

  // Command table
  localparam int unsigned CMD_ENTRIES = 16;
  localparam int unsigned ENTRY_W = $clog2(CMD_ENTRIES);
  localparam int unsigned ACK_COUNT_W = 9;

  // Host addresses in 32-byte beats, 128 beats to a 4 KiB page
  localparam int unsigned BEAT_BYTES_W = 5;
  localparam int unsigned HOST_BEAT_W = apy_pkg::HOST_ADDR_W - BEAT_BYTES_W;
  localparam int unsigned PAGE_BEAT_W = 7;
  localparam int unsigned PAGE_BEATS = 1 << PAGE_BEAT_W;

  localparam int unsigned LAND_W = $clog2(apy_pkg::LANDING_CREDITS + 1);
  localparam int unsigned CTL_ORDER_DEPTH = BURST_SLOTS;
  localparam int unsigned W_FIFO_DEPTH = 4;
  localparam int unsigned LOCAL_W = 16;

  // One burst in flight
  typedef struct packed {
    logic                          write;
    logic                          ctl;
    logic                          ctl_last;
    logic [apy_pkg::CTL_TAG_W-1:0] ctl_tag;
    apy_pkg::dma_op_e              op;
    logic [3:0]                    core;
    logic                          job_id;
    logic [ENTRY_W-1:0]            entry;
    logic [HOST_BEAT_W-1:0]        host_beat;
    logic [BURST_LEN_W-1:0]        len;
    logic [LOCAL_W-1:0]            local_addr;
    logic [7:0]                    ctx;
  } slot_info_t;

  // Key write acknowledge or key read fault, reported against a command
  typedef struct packed {
    logic               valid;
    logic               ack;
    logic               fault;
    logic [ENTRY_W-1:0] entry;
    logic [11:0]        line;
  } key_event_t;

  function automatic logic op_is_key(input apy_pkg::dma_op_e op);
    return (op == apy_pkg::DMA_KEYLOAD) || (op == apy_pkg::DMA_KEYSTORE);
  endfunction

  function automatic logic op_is_write(input apy_pkg::dma_op_e op);
    return (op == apy_pkg::DMA_HSTORE) || (op == apy_pkg::DMA_KEYSTORE);
  endfunction

  // Reads whose beats land in a core's target port
  function automatic logic op_lands(input apy_pkg::dma_op_e op);
    return (op == apy_pkg::DMA_HLOAD) || (op == apy_pkg::DMA_PROG) || (op == apy_pkg::DMA_SEED);
  endfunction

endpackage
