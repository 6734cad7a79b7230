// Apiary-RNS top level. Jobs come from the host rings through the control
// unit, which streams read requests to the DMA, block operations to the MAC
// array and write requests back to the DMA. Tables, tiles and key tiles land
// in their own stores, and finished output blocks leave through the DMA.
module apy_rns_top
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16
) (
    input  logic         clk,
    input  logic         rst_n,
    // AXI4-Lite registers
    input  logic [ 11:0] s_axil_awaddr,
    input  logic [  2:0] s_axil_awprot,
    input  logic         s_axil_awvalid,
    output logic         s_axil_awready,
    input  logic [ 31:0] s_axil_wdata,
    input  logic [  3:0] s_axil_wstrb,
    input  logic         s_axil_wvalid,
    output logic         s_axil_wready,
    output logic [  1:0] s_axil_bresp,
    output logic         s_axil_bvalid,
    input  logic         s_axil_bready,
    input  logic [ 11:0] s_axil_araddr,
    input  logic [  2:0] s_axil_arprot,
    input  logic         s_axil_arvalid,
    output logic         s_axil_arready,
    output logic [ 31:0] s_axil_rdata,
    output logic [  1:0] s_axil_rresp,
    output logic         s_axil_rvalid,
    input  logic         s_axil_rready,
    // AXI4 manager to host memory
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [255:0] m_axi_wdata,
    output logic [ 31:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    // RREADY and BREADY are the synchronized reset itself, high from the
    // first cycle out of reset
    /* verilator lint_off SYNCASYNCNET */
    output logic         m_axi_bready,
    /* verilator lint_on SYNCASYNCNET */
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [255:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    // interrupt
    output logic         irq
);

  localparam int unsigned TILE_ROW_WORDS = (MACS > 16) ? MACS : 16;
  localparam int unsigned TILE_ROW_SEL_W = $clog2(TILE_WORDS / TILE_ROW_WORDS);
  localparam int unsigned GROUP_W = $clog2(TILE_WORDS / MACS);

  // Reset release, one copy for each unit
  localparam int unsigned RESET_REGS = 0;
  localparam int unsigned RESET_CTRL = 1;
  localparam int unsigned RESET_DMA = 2;
  localparam int unsigned RESET_TABLE = 3;
  localparam int unsigned RESET_TILE = 4;
  localparam int unsigned RESET_KEYFIFO = 5;
  localparam int unsigned RESET_OBUF = 6;
  localparam int unsigned RESET_MAC = 7;
  localparam int unsigned RESETS = 8;

  logic             [               RESETS-1:0] sync_unit_rst_n;
  // The register port's copy, which the bound checkers read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         rst_n_sync;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers and control
  ring_cfg_t        [                RINGS-1:0] regs_ctrl_ring_cfg;
  logic             [                RINGS-1:0] regs_ctrl_enable_set;
  logic             [                RINGS-1:0] regs_ctrl_enable_clear;
  logic             [                RINGS-1:0] regs_ctrl_abort;
  ring_status_t     [                RINGS-1:0] ctrl_regs_ring_status;
  logic             [                RINGS-1:0] ctrl_regs_compl_written;
  logic             [                RINGS-1:0] ctrl_regs_ring_error;
  // No contexts, so there is nothing to release
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         regs_release_valid;
  logic             [                CTX_W-1:0] regs_release_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control and DMA
  logic                                         ctrl_dma_ctl_valid;
  logic                                         dma_ctrl_ctl_ready;
  ctl_cmd_t                                     ctrl_dma_ctl;
  logic                                         dma_ctrl_rsp_valid;
  ctl_rsp_t                                     dma_ctrl_rsp;
  logic                                         ctrl_dma_table_valid;
  logic                                         dma_ctrl_table_ready;
  rns_table_req_t                               ctrl_dma_table;
  logic                                         ctrl_dma_read_valid;
  logic                                         dma_ctrl_read_ready;
  rns_read_req_t                                ctrl_dma_read;
  logic                                         ctrl_dma_write_valid;
  logic                                         dma_ctrl_write_ready;
  rns_write_req_t                               ctrl_dma_write;
  logic             [                 JOBS-1:0] ctrl_dma_stop;
  logic                                         dma_ctrl_table_done_valid;
  rns_job_event_t                               dma_ctrl_table_done;
  logic                                         dma_ctrl_data_error_valid;
  rns_job_event_t                               dma_ctrl_data_error;
  logic                                         dma_ctrl_writes_done_valid;
  rns_job_event_t                               dma_ctrl_writes_done;
  logic                                         dma_ctrl_unit_answered;

  // Control and table store
  logic                                         ctrl_table_check_valid;
  rns_table_check_t                             ctrl_table_check;
  logic                                         table_ctrl_checked_valid;
  logic                                         table_ctrl_checked_slot;
  logic                                         table_ctrl_checked_error;

  // Control and MAC array
  logic                                         ctrl_mac_op_valid;
  logic                                         mac_ctrl_op_ready;
  rns_op_t                                      ctrl_mac_op;
  logic                                         mac_ctrl_job_done_valid;
  logic             [                JOB_W-1:0] mac_ctrl_job_done_job;
  logic             [              TERMS_W-1:0] mac_ctrl_tiles_freed;
  logic                                         mac_ctrl_key_freed;

  // Landing
  logic                                         dma_tile_land_valid;
  rns_tile_land_t                               dma_tile_land;
  logic                                         dma_key_land_valid;
  rns_key_land_t                                dma_key_land;
  logic                                         dma_table_land_valid;
  rns_table_land_t                              dma_table_land;
  logic                                         dma_mac_tile_landed;
  logic                                         dma_mac_key_landed;
  logic                                         mac_dma_rhold;

  // MAC array and tile buffer
  logic                                         mac_tile_read_valid;
  logic             [              BLOCK_W-1:0] mac_tile_read_block;
  logic             [       TILE_ROW_SEL_W-1:0] mac_tile_read_row;
  logic             [TILE_ROW_WORDS*COEF_W-1:0] tile_mac_read_data;
  logic                                         mac_tile_wb_valid;
  logic             [              BLOCK_W-1:0] mac_tile_wb_block;
  logic             [       TILE_ROW_SEL_W-1:0] mac_tile_wb_row;
  logic             [TILE_ROW_WORDS*COEF_W-1:0] mac_tile_wb_data;

  // MAC array and key FIFO
  logic                                         mac_key_read_valid;
  logic             [           KEY_TILE_W-1:0] mac_key_read_tile;
  logic             [              GROUP_W-1:0] mac_key_read_row;
  logic             [          MACS*COEF_W-1:0] key_mac_read_data;

  // MAC array and table store
  logic                                         mac_table_read_valid;
  logic                                         mac_table_read_slot;
  logic             [          TABLE_ROW_W-1:0] mac_table_read_row;
  logic             [               BEAT_W-1:0] table_mac_read_data;

  // MAC array, output buffer and DMA
  logic                                         mac_obuf_write_valid;
  logic             [              GROUP_W-1:0] mac_obuf_write_row;
  logic                                         mac_obuf_write_last;
  logic             [          MACS*COEF_W-1:0] mac_obuf_write_data;
  logic                                         obuf_mac_freed;
  logic                                         obuf_dma_block_valid;
  logic                                         dma_obuf_read_valid;
  logic             [         BEAT_INDEX_W-1:0] dma_obuf_read_beat;
  logic             [               BEAT_W-1:0] obuf_dma_read_data;
  logic                                         dma_obuf_pop;

  // Lanes take a term in this cycle: a probe point of the testbench's figures
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         mac_lanes_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_rst_sync #(
      .COPIES(RESETS)
  ) u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (sync_unit_rst_n)
  );

  assign rst_n_sync = sync_unit_rst_n[RESET_REGS];

  // Only the masked block has a reseed interval
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] regs_reseed_interval;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_host_regs #(
      .CORES      (1),
      .LANES      (1),
      .ID_WORD    (RNS_ID_VALUE),
      .CONFIG_WORD({RNS_VERSION, 4'd0, 4'(RINGS), 10'd0, 6'(MACS)}),
      .CONTEXTS   (1'b0)
  ) u_host_regs (
      .clk                      (clk),
      .rst_n                    (sync_unit_rst_n[RESET_REGS]),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .irq                      (irq),
      .regs_disp_ring_cfg       (regs_ctrl_ring_cfg),
      .regs_disp_enable_set     (regs_ctrl_enable_set),
      .regs_disp_enable_clear   (regs_ctrl_enable_clear),
      .regs_disp_abort          (regs_ctrl_abort),
      .regs_disp_release_valid  (regs_release_valid),
      .regs_disp_release_ctx    (regs_release_ctx),
      .disp_regs_ring_status    (ctrl_regs_ring_status),
      .disp_regs_compl_written  (ctrl_regs_compl_written),
      .disp_regs_ring_error     (ctrl_regs_ring_error),
      .disp_regs_reset_busy     (1'b0),
      .disp_regs_release_busy   (1'b0),
      .disp_regs_core_state     ('0),
      .disp_regs_mask_status    ('0),
      .regs_disp_reseed_interval(regs_reseed_interval)
  );

  apy_rns_ctrl u_ctrl (
      .clk                       (clk),
      .rst_n                     (sync_unit_rst_n[RESET_CTRL]),
      .regs_ctrl_ring_cfg        (regs_ctrl_ring_cfg),
      .regs_ctrl_enable_set      (regs_ctrl_enable_set),
      .regs_ctrl_enable_clear    (regs_ctrl_enable_clear),
      .regs_ctrl_abort           (regs_ctrl_abort),
      .ctrl_regs_ring_status     (ctrl_regs_ring_status),
      .ctrl_regs_compl_written   (ctrl_regs_compl_written),
      .ctrl_regs_ring_error      (ctrl_regs_ring_error),
      .ctrl_dma_ctl_valid        (ctrl_dma_ctl_valid),
      .dma_ctrl_ctl_ready        (dma_ctrl_ctl_ready),
      .ctrl_dma_ctl              (ctrl_dma_ctl),
      .dma_ctrl_rsp_valid        (dma_ctrl_rsp_valid),
      .dma_ctrl_rsp              (dma_ctrl_rsp),
      .ctrl_dma_table_valid      (ctrl_dma_table_valid),
      .dma_ctrl_table_ready      (dma_ctrl_table_ready),
      .ctrl_dma_table            (ctrl_dma_table),
      .ctrl_dma_read_valid       (ctrl_dma_read_valid),
      .dma_ctrl_read_ready       (dma_ctrl_read_ready),
      .ctrl_dma_read             (ctrl_dma_read),
      .ctrl_dma_write_valid      (ctrl_dma_write_valid),
      .dma_ctrl_write_ready      (dma_ctrl_write_ready),
      .ctrl_dma_write            (ctrl_dma_write),
      .ctrl_dma_stop             (ctrl_dma_stop),
      .dma_ctrl_table_done_valid (dma_ctrl_table_done_valid),
      .dma_ctrl_table_done       (dma_ctrl_table_done),
      .dma_ctrl_data_error_valid (dma_ctrl_data_error_valid),
      .dma_ctrl_data_error       (dma_ctrl_data_error),
      .dma_ctrl_writes_done_valid(dma_ctrl_writes_done_valid),
      .dma_ctrl_writes_done      (dma_ctrl_writes_done),
      .dma_ctrl_unit_answered    (dma_ctrl_unit_answered),
      .ctrl_table_check_valid    (ctrl_table_check_valid),
      .ctrl_table_check          (ctrl_table_check),
      .table_ctrl_checked_valid  (table_ctrl_checked_valid),
      .table_ctrl_checked_slot   (table_ctrl_checked_slot),
      .table_ctrl_checked_error  (table_ctrl_checked_error),
      .ctrl_mac_op_valid         (ctrl_mac_op_valid),
      .mac_ctrl_op_ready         (mac_ctrl_op_ready),
      .ctrl_mac_op               (ctrl_mac_op),
      .mac_ctrl_job_done_valid   (mac_ctrl_job_done_valid),
      .mac_ctrl_job_done_job     (mac_ctrl_job_done_job),
      .mac_ctrl_tiles_freed      (mac_ctrl_tiles_freed),
      .mac_ctrl_key_freed        (mac_ctrl_key_freed)
  );

  apy_rns_dma u_dma (
      .clk                       (clk),
      .rst_n                     (sync_unit_rst_n[RESET_DMA]),
      .m_axi_awid                (m_axi_awid),
      .m_axi_awaddr              (m_axi_awaddr),
      .m_axi_awlen               (m_axi_awlen),
      .m_axi_awsize              (m_axi_awsize),
      .m_axi_awburst             (m_axi_awburst),
      .m_axi_awcache             (m_axi_awcache),
      .m_axi_awprot              (m_axi_awprot),
      .m_axi_awvalid             (m_axi_awvalid),
      .m_axi_awready             (m_axi_awready),
      .m_axi_wdata               (m_axi_wdata),
      .m_axi_wstrb               (m_axi_wstrb),
      .m_axi_wlast               (m_axi_wlast),
      .m_axi_wvalid              (m_axi_wvalid),
      .m_axi_wready              (m_axi_wready),
      .m_axi_bid                 (m_axi_bid),
      .m_axi_bresp               (m_axi_bresp),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready),
      .m_axi_arid                (m_axi_arid),
      .m_axi_araddr              (m_axi_araddr),
      .m_axi_arlen               (m_axi_arlen),
      .m_axi_arsize              (m_axi_arsize),
      .m_axi_arburst             (m_axi_arburst),
      .m_axi_arcache             (m_axi_arcache),
      .m_axi_arprot              (m_axi_arprot),
      .m_axi_arvalid             (m_axi_arvalid),
      .m_axi_arready             (m_axi_arready),
      .m_axi_rid                 (m_axi_rid),
      .m_axi_rdata               (m_axi_rdata),
      .m_axi_rresp               (m_axi_rresp),
      .m_axi_rlast               (m_axi_rlast),
      .m_axi_rvalid              (m_axi_rvalid),
      .m_axi_rready              (m_axi_rready),
      .ctrl_dma_ctl_valid        (ctrl_dma_ctl_valid),
      .dma_ctrl_ctl_ready        (dma_ctrl_ctl_ready),
      .ctrl_dma_ctl              (ctrl_dma_ctl),
      .dma_ctrl_rsp_valid        (dma_ctrl_rsp_valid),
      .dma_ctrl_rsp              (dma_ctrl_rsp),
      .ctrl_dma_table_valid      (ctrl_dma_table_valid),
      .dma_ctrl_table_ready      (dma_ctrl_table_ready),
      .ctrl_dma_table            (ctrl_dma_table),
      .ctrl_dma_read_valid       (ctrl_dma_read_valid),
      .dma_ctrl_read_ready       (dma_ctrl_read_ready),
      .ctrl_dma_read             (ctrl_dma_read),
      .ctrl_dma_write_valid      (ctrl_dma_write_valid),
      .dma_ctrl_write_ready      (dma_ctrl_write_ready),
      .ctrl_dma_write            (ctrl_dma_write),
      .ctrl_dma_stop             (ctrl_dma_stop),
      .dma_ctrl_table_done_valid (dma_ctrl_table_done_valid),
      .dma_ctrl_table_done       (dma_ctrl_table_done),
      .dma_ctrl_data_error_valid (dma_ctrl_data_error_valid),
      .dma_ctrl_data_error       (dma_ctrl_data_error),
      .dma_ctrl_writes_done_valid(dma_ctrl_writes_done_valid),
      .dma_ctrl_writes_done      (dma_ctrl_writes_done),
      .dma_ctrl_unit_answered    (dma_ctrl_unit_answered),
      .dma_tile_land_valid       (dma_tile_land_valid),
      .dma_tile_land             (dma_tile_land),
      .dma_key_land_valid        (dma_key_land_valid),
      .dma_key_land              (dma_key_land),
      .dma_table_land_valid      (dma_table_land_valid),
      .dma_table_land            (dma_table_land),
      .dma_mac_tile_landed       (dma_mac_tile_landed),
      .dma_mac_key_landed        (dma_mac_key_landed),
      .mac_dma_rhold             (mac_dma_rhold),
      .obuf_dma_block_valid      (obuf_dma_block_valid),
      .dma_obuf_read_valid       (dma_obuf_read_valid),
      .dma_obuf_read_beat        (dma_obuf_read_beat),
      .obuf_dma_read_data        (obuf_dma_read_data),
      .dma_obuf_pop              (dma_obuf_pop)
  );

  apy_rns_table u_table (
      .clk                     (clk),
      .rst_n                   (sync_unit_rst_n[RESET_TABLE]),
      .dma_table_land_valid    (dma_table_land_valid),
      .dma_table_land          (dma_table_land),
      .ctrl_table_check_valid  (ctrl_table_check_valid),
      .ctrl_table_check        (ctrl_table_check),
      .table_ctrl_checked_valid(table_ctrl_checked_valid),
      .table_ctrl_checked_slot (table_ctrl_checked_slot),
      .table_ctrl_checked_error(table_ctrl_checked_error),
      .mac_table_read_valid    (mac_table_read_valid),
      .mac_table_read_slot     (mac_table_read_slot),
      .mac_table_read_row      (mac_table_read_row),
      .table_mac_read_data     (table_mac_read_data)
  );

  apy_rns_tile #(
      .MACS(MACS)
  ) u_tile (
      .clk                (clk),
      .rst_n              (sync_unit_rst_n[RESET_TILE]),
      .dma_tile_land_valid(dma_tile_land_valid),
      .dma_tile_land      (dma_tile_land),
      .mac_tile_wb_valid  (mac_tile_wb_valid),
      .mac_tile_wb_block  (mac_tile_wb_block),
      .mac_tile_wb_row    (mac_tile_wb_row),
      .mac_tile_wb_data   (mac_tile_wb_data),
      .mac_tile_read_valid(mac_tile_read_valid),
      .mac_tile_read_block(mac_tile_read_block),
      .mac_tile_read_row  (mac_tile_read_row),
      .tile_mac_read_data (tile_mac_read_data)
  );

  apy_rns_keyfifo #(
      .MACS(MACS)
  ) u_keyfifo (
      .clk               (clk),
      .rst_n             (sync_unit_rst_n[RESET_KEYFIFO]),
      .dma_key_land_valid(dma_key_land_valid),
      .dma_key_land      (dma_key_land),
      .mac_key_read_valid(mac_key_read_valid),
      .mac_key_read_tile (mac_key_read_tile),
      .mac_key_read_row  (mac_key_read_row),
      .key_mac_read_data (key_mac_read_data)
  );

  apy_rns_obuf #(
      .MACS(MACS)
  ) u_obuf (
      .clk                 (clk),
      .rst_n               (sync_unit_rst_n[RESET_OBUF]),
      .mac_obuf_write_valid(mac_obuf_write_valid),
      .mac_obuf_write_row  (mac_obuf_write_row),
      .mac_obuf_write_last (mac_obuf_write_last),
      .mac_obuf_write_data (mac_obuf_write_data),
      .obuf_mac_freed      (obuf_mac_freed),
      .obuf_dma_block_valid(obuf_dma_block_valid),
      .dma_obuf_read_valid (dma_obuf_read_valid),
      .dma_obuf_read_beat  (dma_obuf_read_beat),
      .obuf_dma_read_data  (obuf_dma_read_data),
      .dma_obuf_pop        (dma_obuf_pop)
  );

  apy_rns_mac #(
      .MACS(MACS)
  ) u_mac (
      .clk                    (clk),
      .rst_n                  (sync_unit_rst_n[RESET_MAC]),
      .ctrl_mac_op_valid      (ctrl_mac_op_valid),
      .mac_ctrl_op_ready      (mac_ctrl_op_ready),
      .ctrl_mac_op            (ctrl_mac_op),
      .mac_ctrl_job_done_valid(mac_ctrl_job_done_valid),
      .mac_ctrl_job_done_job  (mac_ctrl_job_done_job),
      .mac_ctrl_tiles_freed   (mac_ctrl_tiles_freed),
      .mac_ctrl_key_freed     (mac_ctrl_key_freed),
      .dma_mac_tile_landed    (dma_mac_tile_landed),
      .dma_mac_key_landed     (dma_mac_key_landed),
      .mac_dma_rhold          (mac_dma_rhold),
      .mac_tile_read_valid    (mac_tile_read_valid),
      .mac_tile_read_block    (mac_tile_read_block),
      .mac_tile_read_row      (mac_tile_read_row),
      .tile_mac_read_data     (tile_mac_read_data),
      .mac_tile_wb_valid      (mac_tile_wb_valid),
      .mac_tile_wb_block      (mac_tile_wb_block),
      .mac_tile_wb_row        (mac_tile_wb_row),
      .mac_tile_wb_data       (mac_tile_wb_data),
      .mac_key_read_valid     (mac_key_read_valid),
      .mac_key_read_tile      (mac_key_read_tile),
      .mac_key_read_row       (mac_key_read_row),
      .key_mac_read_data      (key_mac_read_data),
      .mac_table_read_valid   (mac_table_read_valid),
      .mac_table_read_slot    (mac_table_read_slot),
      .mac_table_read_row     (mac_table_read_row),
      .table_mac_read_data    (table_mac_read_data),
      .mac_obuf_write_valid   (mac_obuf_write_valid),
      .mac_obuf_write_row     (mac_obuf_write_row),
      .mac_obuf_write_last    (mac_obuf_write_last),
      .mac_obuf_write_data    (mac_obuf_write_data),
      .obuf_mac_freed         (obuf_mac_freed),
      .mac_lanes_busy         (mac_lanes_busy)
  );

endmodule
