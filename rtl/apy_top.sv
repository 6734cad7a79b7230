// Apiary-NTT top level. The host side fetches descriptors and writes
// completions through the DMA's control port, each core runs one job at a
// time with a second one pending, and every key and scratchpad transfer
// crosses the two-plane network.
module apy_top
  import apy_pkg::*;
  import apy_host_pkg::*;
#(
    parameter int unsigned CORES = 8,
    parameter int unsigned LANES = 4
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

  localparam int unsigned TARGETS = KEY_BANKS + CORES;

  // Reset release, one copy for each unit and core
  localparam int unsigned RESET_REGS = 0;
  localparam int unsigned RESET_DISPATCH = 1;
  localparam int unsigned RESET_DMA = 2;
  localparam int unsigned RESET_NOC = 3;
  localparam int unsigned RESET_KEYMEM = 4;
  localparam int unsigned RESET_CORE = 5;
  localparam int unsigned RESETS = RESET_CORE + CORES;

  logic         [ RESETS-1:0] sync_unit_rst_n;
  // The register port's copy, which the bound monitors read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       rst_n_sync;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register file and dispatcher
  ring_cfg_t    [  RINGS-1:0] regs_disp_ring_cfg;
  logic         [  RINGS-1:0] regs_disp_enable_set;
  logic         [  RINGS-1:0] regs_disp_enable_clear;
  logic         [  RINGS-1:0] regs_disp_abort;
  logic                       regs_disp_release_valid;
  logic         [  CTX_W-1:0] regs_disp_release_ctx;
  ring_status_t [  RINGS-1:0] disp_regs_ring_status;
  logic         [  RINGS-1:0] disp_regs_compl_written;
  logic         [  RINGS-1:0] disp_regs_ring_error;
  logic                       disp_regs_reset_busy;
  logic                       disp_regs_release_busy;
  core_state_t  [  CORES-1:0] disp_regs_core_state;

  // Dispatcher and DMA control port
  logic                       disp_dma_ctl_valid;
  logic                       dma_disp_ctl_ready;
  ctl_cmd_t                   disp_dma_ctl;
  logic                       dma_disp_rsp_valid;
  ctl_rsp_t                   dma_disp_rsp;

  // Dispatcher and cores
  logic         [  CORES-1:0] disp_core_job_valid;
  logic         [  CORES-1:0] core_disp_job_ready;
  job_t                       disp_core_job;
  logic         [  CORES-1:0] core_disp_end_valid;
  logic         [  CORES-1:0] disp_core_end_ready;
  job_end_t     [  CORES-1:0] core_disp_end;
  logic         [  CORES-1:0] disp_core_abort_valid;
  logic         [  CORES-1:0] disp_core_abort_job_id;
  core_state_t  [  CORES-1:0] core_disp_state;

  // Dispatcher and key memory
  logic                       disp_key_release_valid;
  logic         [        7:0] disp_key_release_ctx;
  logic                       key_disp_release_busy;
  logic                       key_disp_reset_busy;

  // Cores and DMA
  logic         [  CORES-1:0] core_dma_cmd_valid;
  logic         [  CORES-1:0] dma_core_cmd_ready;
  dma_cmd_t     [  CORES-1:0] core_dma_cmd;
  logic         [  CORES-1:0] core_dma_seed_valid;
  logic         [  CORES-1:0] dma_core_seed_ready;
  dma_cmd_t     [  CORES-1:0] core_dma_seed;
  logic         [  CORES-1:0] core_dma_land_credit;
  logic         [  CORES-1:0] core_dma_abort_valid;
  logic         [  CORES-1:0] core_dma_abort_job_id;
  logic         [  CORES-1:0] dma_core_abort_done;
  logic         [2*CORES-1:0] dma_core_bus_error;

  // Network ports
  flit_t        [    CORES:0] init_noc_req_flit;
  logic         [    CORES:0] init_noc_req_valid;
  logic         [    CORES:0] noc_init_req_credit;
  flit_t        [TARGETS-1:0] noc_tgt_req_flit;
  logic         [TARGETS-1:0] noc_tgt_req_valid;
  logic         [TARGETS-1:0] tgt_noc_req_credit;
  flit_t        [TARGETS-1:0] tgt_noc_rsp_flit;
  logic         [TARGETS-1:0] tgt_noc_rsp_valid;
  logic         [TARGETS-1:0] noc_tgt_rsp_credit;
  flit_t        [    CORES:0] noc_init_rsp_flit;
  logic         [    CORES:0] noc_init_rsp_valid;
  logic         [    CORES:0] init_noc_rsp_credit;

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
      .CORES(CORES),
      .LANES(LANES)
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
      .regs_disp_ring_cfg       (regs_disp_ring_cfg),
      .regs_disp_enable_set     (regs_disp_enable_set),
      .regs_disp_enable_clear   (regs_disp_enable_clear),
      .regs_disp_abort          (regs_disp_abort),
      .regs_disp_release_valid  (regs_disp_release_valid),
      .regs_disp_release_ctx    (regs_disp_release_ctx),
      .disp_regs_ring_status    (disp_regs_ring_status),
      .disp_regs_compl_written  (disp_regs_compl_written),
      .disp_regs_ring_error     (disp_regs_ring_error),
      .disp_regs_reset_busy     (disp_regs_reset_busy),
      .disp_regs_release_busy   (disp_regs_release_busy),
      .disp_regs_core_state     (disp_regs_core_state),
      .disp_regs_mask_status    ('0),
      .regs_disp_reseed_interval(regs_reseed_interval)
  );

  apy_dispatch #(
      .CORES(CORES)
  ) u_dispatch (
      .clk                    (clk),
      .rst_n                  (sync_unit_rst_n[RESET_DISPATCH]),
      .regs_disp_ring_cfg     (regs_disp_ring_cfg),
      .regs_disp_enable_set   (regs_disp_enable_set),
      .regs_disp_enable_clear (regs_disp_enable_clear),
      .regs_disp_abort        (regs_disp_abort),
      .regs_disp_release_valid(regs_disp_release_valid),
      .regs_disp_release_ctx  (regs_disp_release_ctx),
      .disp_regs_ring_status  (disp_regs_ring_status),
      .disp_regs_compl_written(disp_regs_compl_written),
      .disp_regs_ring_error   (disp_regs_ring_error),
      .disp_regs_reset_busy   (disp_regs_reset_busy),
      .disp_regs_release_busy (disp_regs_release_busy),
      .disp_regs_core_state   (disp_regs_core_state),
      .disp_dma_ctl_valid     (disp_dma_ctl_valid),
      .dma_disp_ctl_ready     (dma_disp_ctl_ready),
      .disp_dma_ctl           (disp_dma_ctl),
      .dma_disp_rsp_valid     (dma_disp_rsp_valid),
      .dma_disp_rsp           (dma_disp_rsp),
      .disp_core_job_valid    (disp_core_job_valid),
      .core_disp_job_ready    (core_disp_job_ready),
      .disp_core_job          (disp_core_job),
      .core_disp_end_valid    (core_disp_end_valid),
      .disp_core_end_ready    (disp_core_end_ready),
      .core_disp_end          (core_disp_end),
      .disp_core_abort_valid  (disp_core_abort_valid),
      .disp_core_abort_job_id (disp_core_abort_job_id),
      .core_disp_state        (core_disp_state),
      .disp_key_release_valid (disp_key_release_valid),
      .disp_key_release_ctx   (disp_key_release_ctx),
      .key_disp_release_busy  (key_disp_release_busy),
      .key_disp_reset_busy    (key_disp_reset_busy)
  );

  apy_dma #(
      .CORES(CORES)
  ) u_dma (
      .clk                  (clk),
      .rst_n                (sync_unit_rst_n[RESET_DMA]),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .disp_dma_ctl_valid   (disp_dma_ctl_valid),
      .dma_disp_ctl_ready   (dma_disp_ctl_ready),
      .disp_dma_ctl         (disp_dma_ctl),
      .dma_disp_rsp_valid   (dma_disp_rsp_valid),
      .dma_disp_rsp         (dma_disp_rsp),
      .core_dma_cmd_valid   (core_dma_cmd_valid),
      .dma_core_cmd_ready   (dma_core_cmd_ready),
      .core_dma_cmd         (core_dma_cmd),
      .core_dma_seed_valid  (core_dma_seed_valid),
      .dma_core_seed_ready  (dma_core_seed_ready),
      .core_dma_seed        (core_dma_seed),
      .core_dma_land_credit (core_dma_land_credit),
      .core_dma_abort_valid (core_dma_abort_valid),
      .core_dma_abort_job_id(core_dma_abort_job_id),
      .dma_core_abort_done  (dma_core_abort_done),
      .dma_core_bus_error   (dma_core_bus_error),
      .dma_noc_req_flit     (init_noc_req_flit[CORES]),
      .dma_noc_req_valid    (init_noc_req_valid[CORES]),
      .noc_dma_req_credit   (noc_init_req_credit[CORES]),
      .noc_dma_rsp_flit     (noc_init_rsp_flit[CORES]),
      .noc_dma_rsp_valid    (noc_init_rsp_valid[CORES]),
      .dma_noc_rsp_credit   (init_noc_rsp_credit[CORES])
  );

  apy_noc #(
      .CORES(CORES)
  ) u_noc (
      .clk                (clk),
      .rst_n              (sync_unit_rst_n[RESET_NOC]),
      .init_noc_req_flit  (init_noc_req_flit),
      .init_noc_req_valid (init_noc_req_valid),
      .noc_init_req_credit(noc_init_req_credit),
      .noc_tgt_req_flit   (noc_tgt_req_flit),
      .noc_tgt_req_valid  (noc_tgt_req_valid),
      .tgt_noc_req_credit (tgt_noc_req_credit),
      .tgt_noc_rsp_flit   (tgt_noc_rsp_flit),
      .tgt_noc_rsp_valid  (tgt_noc_rsp_valid),
      .noc_tgt_rsp_credit (noc_tgt_rsp_credit),
      .noc_init_rsp_flit  (noc_init_rsp_flit),
      .noc_init_rsp_valid (noc_init_rsp_valid),
      .init_noc_rsp_credit(init_noc_rsp_credit)
  );

  apy_keymem u_keymem (
      .clk                   (clk),
      .rst_n                 (sync_unit_rst_n[RESET_KEYMEM]),
      .noc_bank_req_flit     (noc_tgt_req_flit[KEY_BANKS-1:0]),
      .noc_bank_req_valid    (noc_tgt_req_valid[KEY_BANKS-1:0]),
      .bank_noc_req_credit   (tgt_noc_req_credit[KEY_BANKS-1:0]),
      .bank_noc_rsp_flit     (tgt_noc_rsp_flit[KEY_BANKS-1:0]),
      .bank_noc_rsp_valid    (tgt_noc_rsp_valid[KEY_BANKS-1:0]),
      .noc_bank_rsp_credit   (noc_tgt_rsp_credit[KEY_BANKS-1:0]),
      .disp_key_release_valid(disp_key_release_valid),
      .disp_key_release_ctx  (disp_key_release_ctx),
      .key_disp_release_busy (key_disp_release_busy),
      .key_disp_reset_busy   (key_disp_reset_busy)
  );

  for (genvar core = 0; core < CORES; core++) begin : g_core
    apy_core #(
        .CORE_ID(core),
        .LANES  (LANES)
    ) u_core (
        .clk                    (clk),
        .rst_n                  (sync_unit_rst_n[RESET_CORE+core]),
        .disp_core_job_valid    (disp_core_job_valid[core]),
        .core_disp_job_ready    (core_disp_job_ready[core]),
        .disp_core_job          (disp_core_job),
        .core_disp_end_valid    (core_disp_end_valid[core]),
        .disp_core_end_ready    (disp_core_end_ready[core]),
        .core_disp_end          (core_disp_end[core]),
        .disp_core_abort_valid  (disp_core_abort_valid[core]),
        .disp_core_abort_job_id (disp_core_abort_job_id[core]),
        .core_disp_state        (core_disp_state[core]),
        .core_dma_cmd_valid     (core_dma_cmd_valid[core]),
        .dma_core_cmd_ready     (dma_core_cmd_ready[core]),
        .core_dma_cmd           (core_dma_cmd[core]),
        .core_dma_seed_valid    (core_dma_seed_valid[core]),
        .dma_core_seed_ready    (dma_core_seed_ready[core]),
        .core_dma_seed          (core_dma_seed[core]),
        .core_dma_land_credit   (core_dma_land_credit[core]),
        .core_dma_abort_valid   (core_dma_abort_valid[core]),
        .core_dma_abort_job_id  (core_dma_abort_job_id[core]),
        .dma_core_abort_done    (dma_core_abort_done[core]),
        .dma_core_bus_error     (dma_core_bus_error[2*core+:2]),
        .core_noc_req_flit      (init_noc_req_flit[core]),
        .core_noc_req_valid     (init_noc_req_valid[core]),
        .noc_core_req_credit    (noc_init_req_credit[core]),
        .noc_core_rsp_flit      (noc_init_rsp_flit[core]),
        .noc_core_rsp_valid     (noc_init_rsp_valid[core]),
        .core_noc_rsp_credit    (init_noc_rsp_credit[core]),
        .noc_core_tgt_req_flit  (noc_tgt_req_flit[KEY_BANKS+core]),
        .noc_core_tgt_req_valid (noc_tgt_req_valid[KEY_BANKS+core]),
        .core_noc_tgt_req_credit(tgt_noc_req_credit[KEY_BANKS+core]),
        .core_noc_tgt_rsp_flit  (tgt_noc_rsp_flit[KEY_BANKS+core]),
        .core_noc_tgt_rsp_valid (tgt_noc_rsp_valid[KEY_BANKS+core]),
        .noc_core_tgt_rsp_credit(noc_tgt_rsp_credit[KEY_BANKS+core])
    );
  end

endmodule
