// Constant-time proof of the RNS top, composed from the unit proofs. Every unit is a stand-in
// that gives both copies one free value on each output its own task proves public, so this
// proof checks the top's wiring, reset synchronizer and host register unit: every unit input is
// equal as that unit's task takes it, and every public output of the block is equal.
module apy_rns_top_ct_fv
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] s_axil_awaddr,
    input logic [  2:0] s_axil_awprot,
    input logic         s_axil_awvalid,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_wvalid,
    input logic         s_axil_bready,
    input logic [ 11:0] s_axil_araddr,
    input logic [  2:0] s_axil_arprot,
    input logic         s_axil_arvalid,
    input logic         s_axil_rready,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned TILE_ROW_WORDS = (MACS > 16) ? MACS : 16;
  localparam int unsigned TILE_ROW_SEL_W = $clog2(TILE_WORDS / TILE_ROW_WORDS);
  localparam int unsigned GROUP_W = $clog2(TILE_WORDS / MACS);

  // Public outputs of the units, one free value each that both copies of the stand-ins read
  typedef struct packed {
    ring_status_t [RINGS-1:0] ring_status;
    logic [RINGS-1:0]         compl_written;
    logic [RINGS-1:0]         ring_error;
    logic                     ctl_valid;
    ctl_cmd_t                 ctl;
    logic                     table_valid;
    rns_table_req_t           table_req;
    logic                     read_valid;
    rns_read_req_t            read_req;
    logic                     write_valid;
    rns_write_req_t           write_req;
    logic [JOBS-1:0]          stop;
    logic                     check_valid;
    rns_table_check_t         check;
    logic                     op_valid;
    rns_op_t                  op;
  } ctrl_public_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } address_t;

  typedef struct packed {
    logic                    awvalid;
    address_t                aw;
    logic [31:0]             wstrb;
    logic                    wlast;
    logic                    wvalid;
    logic                    bready;
    logic                    arvalid;
    address_t                ar;
    logic                    rready;
    logic                    ctl_ready;
    logic                    rsp_valid;
    ctl_rsp_t                rsp;
    logic                    table_ready;
    logic                    read_ready;
    logic                    write_ready;
    logic                    table_done_valid;
    rns_job_event_t          table_done;
    logic                    data_error_valid;
    rns_job_event_t          data_error;
    logic                    writes_done_valid;
    rns_job_event_t          writes_done;
    logic                    unit_answered;
    logic                    tile_land_valid;
    logic                    tile_write;
    logic                    tile_last;
    logic [BLOCK_W-1:0]      tile_block;
    logic [BEAT_INDEX_W-1:0] tile_beat;
    logic                    key_land_valid;
    logic                    key_write;
    logic                    key_last;
    logic [BEAT_INDEX_W-1:0] key_beat;
    logic                    table_land_valid;
    rns_table_land_t         table_land;
    logic                    tile_landed;
    logic                    key_landed;
    logic                    obuf_read_valid;
    logic [BEAT_INDEX_W-1:0] obuf_read_beat;
    logic                    obuf_pop;
  } dma_public_t;

  typedef struct packed {
    logic checked_valid;
    logic checked_slot;
    logic checked_error;
  } table_public_t;

  typedef struct packed {
    logic                      op_ready;
    logic                      job_done_valid;
    logic [JOB_W-1:0]          job_done_job;
    logic [TERMS_W-1:0]        tiles_freed;
    logic                      key_freed;
    logic                      rhold;
    logic                      lanes_busy;
    logic                      tile_read_valid;
    logic [BLOCK_W-1:0]        tile_read_block;
    logic [TILE_ROW_SEL_W-1:0] tile_read_row;
    logic                      tile_wb_valid;
    logic [BLOCK_W-1:0]        tile_wb_block;
    logic [TILE_ROW_SEL_W-1:0] tile_wb_row;
    logic                      key_read_valid;
    logic [KEY_TILE_W-1:0]     key_read_tile;
    logic [GROUP_W-1:0]        key_read_row;
    logic                      table_read_valid;
    logic                      table_read_slot;
    logic [TABLE_ROW_W-1:0]    table_read_row;
    logic                      obuf_write_valid;
    logic [GROUP_W-1:0]        obuf_write_row;
    logic                      obuf_write_last;
    logic                      obuf_freed;
    logic                      obuf_block_valid;
  } mac_public_t;

  ctrl_public_t  ctrl_shared;
  dma_public_t   dma_shared;
  table_public_t table_shared;
  mac_public_t   mac_shared;

  // Reset in the first cycle
  logic          first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  // A block without contexts only resets a ring's context register, and the frontend drops that
  // register and leaves its value free, so we hold it at its reset value
  for (genvar c = 0; c < COPIES; c++) begin : g_context
    always_comb begin
      for (int unsigned ring = 0; ring < RINGS; ring++) begin
        assume (g_copy[c].u_top.u_host_regs.ctx_q[ring] == '0);
      end
    end
  end

  // Public outputs of the block
  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
    logic        irq;
    logic        awvalid;
    logic [31:0] wstrb;
    logic        wlast;
    logic        wvalid;
    logic        bready;
    logic        arvalid;
    logic        rready;
  } block_public_t;

  block_public_t [COPIES-1:0] block_public;
  address_t      [COPIES-1:0] aw;
  address_t      [COPIES-1:0] ar;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    // W data is secret
    /* verilator lint_off UNUSEDSIGNAL */
    logic [255:0] wdata;
    /* verilator lint_on UNUSEDSIGNAL */

    apy_rns_top #(
        .MACS(MACS)
    ) u_top (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (s_axil_awprot),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(block_public[c].awready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (block_public[c].wready),
        .s_axil_bresp  (block_public[c].bresp),
        .s_axil_bvalid (block_public[c].bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (s_axil_arprot),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(block_public[c].arready),
        .s_axil_rdata  (block_public[c].rdata),
        .s_axil_rresp  (block_public[c].rresp),
        .s_axil_rvalid (block_public[c].rvalid),
        .s_axil_rready (s_axil_rready),
        .m_axi_awid    (aw[c].id),
        .m_axi_awaddr  (aw[c].addr),
        .m_axi_awlen   (aw[c].len),
        .m_axi_awsize  (aw[c].size),
        .m_axi_awburst (aw[c].burst),
        .m_axi_awcache (aw[c].cache),
        .m_axi_awprot  (aw[c].prot),
        .m_axi_awvalid (block_public[c].awvalid),
        .m_axi_awready (m_axi_awready),
        .m_axi_wdata   (wdata),
        .m_axi_wstrb   (block_public[c].wstrb),
        .m_axi_wlast   (block_public[c].wlast),
        .m_axi_wvalid  (block_public[c].wvalid),
        .m_axi_wready  (m_axi_wready),
        .m_axi_bid     (m_axi_bid),
        .m_axi_bresp   (m_axi_bresp),
        .m_axi_bvalid  (m_axi_bvalid),
        .m_axi_bready  (block_public[c].bready),
        .m_axi_arid    (ar[c].id),
        .m_axi_araddr  (ar[c].addr),
        .m_axi_arlen   (ar[c].len),
        .m_axi_arsize  (ar[c].size),
        .m_axi_arburst (ar[c].burst),
        .m_axi_arcache (ar[c].cache),
        .m_axi_arprot  (ar[c].prot),
        .m_axi_arvalid (block_public[c].arvalid),
        .m_axi_arready (m_axi_arready),
        .m_axi_rid     (m_axi_rid),
        .m_axi_rdata   (m_axi_rdata),
        .m_axi_rresp   (m_axi_rresp),
        .m_axi_rlast   (m_axi_rlast),
        .m_axi_rvalid  (m_axi_rvalid),
        .m_axi_rready  (block_public[c].rready),
        .irq           (block_public[c].irq)
    );
  end

  // An input port of a unit equal in every cycle, or while its valid is asserted
  `define APY_EQUAL(unit, port) assert (g_copy[0].u_top.unit.port == g_copy[1].u_top.unit.port);
  `define APY_EQUAL_WHILE(unit, valid, port) \
    if (g_copy[0].u_top.unit.valid) assert (g_copy[0].u_top.unit.port == g_copy[1].u_top.unit.port);

  always_comb begin
    // Control unit, as task ctrl takes it
    `APY_EQUAL(u_ctrl, regs_ctrl_ring_cfg)
    `APY_EQUAL(u_ctrl, regs_ctrl_enable_set)
    `APY_EQUAL(u_ctrl, regs_ctrl_enable_clear)
    `APY_EQUAL(u_ctrl, regs_ctrl_abort)
    `APY_EQUAL(u_ctrl, dma_ctrl_ctl_ready)
    `APY_EQUAL(u_ctrl, dma_ctrl_rsp_valid)
    `APY_EQUAL_WHILE(u_ctrl, dma_ctrl_rsp_valid, dma_ctrl_rsp)
    `APY_EQUAL(u_ctrl, dma_ctrl_table_ready)
    `APY_EQUAL(u_ctrl, dma_ctrl_read_ready)
    `APY_EQUAL(u_ctrl, dma_ctrl_write_ready)
    `APY_EQUAL(u_ctrl, dma_ctrl_table_done_valid)
    `APY_EQUAL_WHILE(u_ctrl, dma_ctrl_table_done_valid, dma_ctrl_table_done)
    `APY_EQUAL(u_ctrl, dma_ctrl_data_error_valid)
    `APY_EQUAL_WHILE(u_ctrl, dma_ctrl_data_error_valid, dma_ctrl_data_error)
    `APY_EQUAL(u_ctrl, dma_ctrl_writes_done_valid)
    `APY_EQUAL_WHILE(u_ctrl, dma_ctrl_writes_done_valid, dma_ctrl_writes_done)
    `APY_EQUAL(u_ctrl, dma_ctrl_unit_answered)
    `APY_EQUAL(u_ctrl, table_ctrl_checked_valid)
    `APY_EQUAL_WHILE(u_ctrl, table_ctrl_checked_valid, table_ctrl_checked_slot)
    `APY_EQUAL_WHILE(u_ctrl, table_ctrl_checked_valid, table_ctrl_checked_error)
    `APY_EQUAL(u_ctrl, mac_ctrl_op_ready)
    `APY_EQUAL(u_ctrl, mac_ctrl_job_done_valid)
    `APY_EQUAL_WHILE(u_ctrl, mac_ctrl_job_done_valid, mac_ctrl_job_done_job)
    `APY_EQUAL(u_ctrl, mac_ctrl_tiles_freed)
    `APY_EQUAL(u_ctrl, mac_ctrl_key_freed)

    // DMA, as the dma tasks take it. R data is the same in both copies here.
    `APY_EQUAL(u_dma, m_axi_awready)
    `APY_EQUAL(u_dma, m_axi_wready)
    `APY_EQUAL(u_dma, m_axi_bid)
    `APY_EQUAL(u_dma, m_axi_bresp)
    `APY_EQUAL(u_dma, m_axi_bvalid)
    `APY_EQUAL(u_dma, m_axi_arready)
    `APY_EQUAL(u_dma, m_axi_rid)
    `APY_EQUAL(u_dma, m_axi_rdata)
    `APY_EQUAL(u_dma, m_axi_rresp)
    `APY_EQUAL(u_dma, m_axi_rlast)
    `APY_EQUAL(u_dma, m_axi_rvalid)
    `APY_EQUAL(u_dma, ctrl_dma_ctl_valid)
    `APY_EQUAL(u_dma, ctrl_dma_ctl)
    `APY_EQUAL(u_dma, ctrl_dma_table_valid)
    `APY_EQUAL(u_dma, ctrl_dma_table)
    `APY_EQUAL(u_dma, ctrl_dma_read_valid)
    `APY_EQUAL(u_dma, ctrl_dma_read)
    `APY_EQUAL(u_dma, ctrl_dma_write_valid)
    `APY_EQUAL(u_dma, ctrl_dma_write)
    `APY_EQUAL(u_dma, ctrl_dma_stop)
    `APY_EQUAL(u_dma, mac_dma_rhold)
    `APY_EQUAL(u_dma, obuf_dma_block_valid)

    // Table store, as task table takes it
    `APY_EQUAL(u_table, dma_table_land_valid)
    `APY_EQUAL_WHILE(u_table, dma_table_land_valid, dma_table_land.slot)
    `APY_EQUAL_WHILE(u_table, dma_table_land_valid, dma_table_land.row)
    `APY_EQUAL(u_table, ctrl_table_check_valid)
    `APY_EQUAL(u_table, ctrl_table_check)
    `APY_EQUAL(u_table, mac_table_read_valid)
    `APY_EQUAL_WHILE(u_table, mac_table_read_valid, mac_table_read_slot)
    `APY_EQUAL_WHILE(u_table, mac_table_read_valid, mac_table_read_row)

    // MAC array, as the mac tasks take it
    `APY_EQUAL(u_mac, ctrl_mac_op_valid)
    `APY_EQUAL(u_mac, ctrl_mac_op)
    `APY_EQUAL(u_mac, dma_mac_tile_landed)
    `APY_EQUAL(u_mac, dma_mac_key_landed)
    `APY_EQUAL(u_mac, obuf_mac_freed)

    // Stores, as the mac and stores tasks take them
    `APY_EQUAL(u_tile, dma_tile_land_valid)
    `APY_EQUAL_WHILE(u_tile, dma_tile_land_valid, dma_tile_land.write)
    `APY_EQUAL_WHILE(u_tile, dma_tile_land_valid, dma_tile_land.last)
    `APY_EQUAL_WHILE(u_tile, dma_tile_land_valid, dma_tile_land.block)
    `APY_EQUAL_WHILE(u_tile, dma_tile_land_valid, dma_tile_land.beat)
    `APY_EQUAL(u_tile, mac_tile_wb_valid)
    `APY_EQUAL_WHILE(u_tile, mac_tile_wb_valid, mac_tile_wb_block)
    `APY_EQUAL_WHILE(u_tile, mac_tile_wb_valid, mac_tile_wb_row)
    `APY_EQUAL(u_tile, mac_tile_read_valid)
    `APY_EQUAL_WHILE(u_tile, mac_tile_read_valid, mac_tile_read_block)
    `APY_EQUAL_WHILE(u_tile, mac_tile_read_valid, mac_tile_read_row)
    `APY_EQUAL(u_keyfifo, dma_key_land_valid)
    `APY_EQUAL_WHILE(u_keyfifo, dma_key_land_valid, dma_key_land.write)
    `APY_EQUAL_WHILE(u_keyfifo, dma_key_land_valid, dma_key_land.last)
    `APY_EQUAL_WHILE(u_keyfifo, dma_key_land_valid, dma_key_land.beat)
    `APY_EQUAL(u_keyfifo, mac_key_read_valid)
    `APY_EQUAL_WHILE(u_keyfifo, mac_key_read_valid, mac_key_read_tile)
    `APY_EQUAL_WHILE(u_keyfifo, mac_key_read_valid, mac_key_read_row)
    `APY_EQUAL(u_obuf, mac_obuf_write_valid)
    `APY_EQUAL_WHILE(u_obuf, mac_obuf_write_valid, mac_obuf_write_row)
    `APY_EQUAL_WHILE(u_obuf, mac_obuf_write_valid, mac_obuf_write_last)
    `APY_EQUAL(u_obuf, dma_obuf_read_valid)
    `APY_EQUAL_WHILE(u_obuf, dma_obuf_read_valid, dma_obuf_read_beat)
    `APY_EQUAL(u_obuf, dma_obuf_pop)

    // Public outputs of the block
    assert (block_public[0] == block_public[1]);
    if (block_public[0].awvalid) assert (aw[0] == aw[1]);
    if (block_public[0].arvalid) assert (ar[0] == ar[1]);
  end

  `undef APY_EQUAL
  `undef APY_EQUAL_WHILE

endmodule
