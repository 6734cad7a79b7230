// Apiary-Mask top level. Jobs come from the host rings one at a time and run
// on one masked core, whose every polynomial lives as two arithmetic shares in
// two scratchpads. The DMA moves descriptors, programs, seeds and share data,
// and the mask unit is keyed from the entropy port.
module apy_msk_top #(
    parameter int unsigned LANES = 2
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
    output logic         irq,
    // entropy source
    input  logic         entropy_valid,
    output logic         entropy_ready,
    input  logic [ 31:0] entropy_data
);

  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_msk_pkg::*;

  logic regs_bvalid;
  logic regs_rvalid;
  logic mask_entropy_ready;
  // Reset release, one copy for each unit
  localparam int unsigned RESET_REGS = 0;
  localparam int unsigned RESET_CTRL = 1;
  localparam int unsigned RESET_CORE = 2;
  localparam int unsigned RESET_MASK = 3;
  localparam int unsigned RESET_DMA = 4;
  localparam int unsigned RESETS = 5;

  logic [RESETS-1:0] sync_unit_rst_n;
  // The register port's copy, which the bound checkers also read
  logic rst_n_sync;

  // Registers and control
  ring_cfg_t [RINGS-1:0] regs_ctrl_ring_cfg;
  logic [RINGS-1:0] regs_ctrl_enable_set;
  logic [RINGS-1:0] regs_ctrl_enable_clear;
  logic [RINGS-1:0] regs_ctrl_abort;
  ring_status_t [RINGS-1:0] ctrl_regs_ring_status;
  logic [RINGS-1:0] ctrl_regs_compl_written;
  logic [RINGS-1:0] ctrl_regs_ring_error;
  logic [7:0] regs_ctrl_reseed_interval;
  logic [2:0] ctrl_regs_mask_status;
  // No contexts, so there is nothing to release
  /* verilator lint_off UNUSEDSIGNAL */
  logic regs_release_valid;
  logic [CTX_W-1:0] regs_release_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control and DMA
  logic ctrl_dma_ctl_valid;
  logic dma_ctrl_ctl_ready;
  ctl_cmd_t ctrl_dma_ctl;
  logic dma_ctrl_rsp_valid;
  ctl_rsp_t dma_ctrl_rsp;
  logic [1:0][31:0] ctrl_dma_share_offset;
  logic [1:0] ctrl_dma_job_halt;

  // Control and core
  logic ctrl_core_job_valid;
  logic core_ctrl_job_ready;
  job_t ctrl_core_job;
  logic ctrl_core_job_share_misaligned;
  logic core_ctrl_end_valid;
  logic ctrl_core_end_ready;
  job_end_t core_ctrl_end;
  logic ctrl_core_abort_valid;
  logic ctrl_core_abort_job_id;
  // The registers show no core state in this block
  /* verilator lint_off UNUSEDSIGNAL */
  core_state_t core_ctrl_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic core_ctrl_key_wait;

  // Core and DMA
  logic core_dma_cmd_valid;
  logic dma_core_cmd_ready;
  dma_cmd_t core_dma_cmd;
  logic core_dma_seed_valid;
  logic dma_core_seed_ready;
  dma_cmd_t core_dma_seed;
  logic core_dma_abort_valid;
  logic core_dma_abort_job_id;
  logic dma_core_abort_done;
  logic [1:0] dma_core_bus_error;
  flit_t [SHARES-1:0] dma_core_req_flit;
  logic [SHARES-1:0] dma_core_req_valid;
  logic [SHARES-1:0] core_dma_land_credit;
  flit_t [SHARES-1:0] core_dma_rsp_flit;
  logic [SHARES-1:0] core_dma_rsp_valid;
  logic [SHARES-1:0] dma_core_rsp_credit;

  // Mask unit
  logic ctrl_mask_rekey;
  logic mask_ctrl_keyed;
  logic mask_ctrl_keying;
  logic core_mask_job_start;
  logic [COEF_W-1:0] core_mask_q;
  msk_mask_flags_t [LANES-1:0] core_mask_take;
  msk_lane_masks_t [LANES-1:0] mask_core_masks;
  // Each mask's valid is for the bound checker, the lanes take masks by timing
  /* verilator lint_off UNUSEDSIGNAL */
  msk_mask_flags_t [LANES-1:0] mask_core_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_rst_sync #(
      .COPIES(RESETS)
  ) u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (sync_unit_rst_n)
  );

  assign rst_n_sync = sync_unit_rst_n[RESET_REGS];

  apy_host_regs #(
      .CORES      (1),
      .LANES      (LANES),
      .ID_WORD    (MSK_ID_VALUE),
      .CONFIG_WORD({MSK_VERSION, 4'd0, 4'(RINGS), 12'd0, 4'(LANES)}),
      .CONTEXTS   (1'b0),
      .MASK_REGS  (1'b1)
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
      .s_axil_bvalid            (regs_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .s_axil_rvalid            (regs_rvalid),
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
      .disp_regs_mask_status    (ctrl_regs_mask_status),
      .regs_disp_reseed_interval(regs_ctrl_reseed_interval)
  );

  apy_msk_ctrl u_ctrl (
      .clk                           (clk),
      .rst_n                         (sync_unit_rst_n[RESET_CTRL]),
      .regs_ctrl_ring_cfg            (regs_ctrl_ring_cfg),
      .regs_ctrl_enable_set          (regs_ctrl_enable_set),
      .regs_ctrl_enable_clear        (regs_ctrl_enable_clear),
      .regs_ctrl_abort               (regs_ctrl_abort),
      .ctrl_regs_ring_status         (ctrl_regs_ring_status),
      .ctrl_regs_compl_written       (ctrl_regs_compl_written),
      .ctrl_regs_ring_error          (ctrl_regs_ring_error),
      .regs_ctrl_reseed_interval     (regs_ctrl_reseed_interval),
      .ctrl_regs_mask_status         (ctrl_regs_mask_status),
      .ctrl_dma_ctl_valid            (ctrl_dma_ctl_valid),
      .dma_ctrl_ctl_ready            (dma_ctrl_ctl_ready),
      .ctrl_dma_ctl                  (ctrl_dma_ctl),
      .dma_ctrl_rsp_valid            (dma_ctrl_rsp_valid),
      .dma_ctrl_rsp                  (dma_ctrl_rsp),
      .ctrl_dma_share_offset         (ctrl_dma_share_offset),
      .ctrl_dma_job_halt             (ctrl_dma_job_halt),
      .ctrl_core_job_valid           (ctrl_core_job_valid),
      .core_ctrl_job_ready           (core_ctrl_job_ready),
      .ctrl_core_job                 (ctrl_core_job),
      .ctrl_core_job_share_misaligned(ctrl_core_job_share_misaligned),
      .core_ctrl_end_valid           (core_ctrl_end_valid),
      .ctrl_core_end_ready           (ctrl_core_end_ready),
      .core_ctrl_end                 (core_ctrl_end),
      .ctrl_core_abort_valid         (ctrl_core_abort_valid),
      .ctrl_core_abort_job_id        (ctrl_core_abort_job_id),
      .core_ctrl_key_wait            (core_ctrl_key_wait),
      .ctrl_mask_rekey               (ctrl_mask_rekey),
      .mask_ctrl_keyed               (mask_ctrl_keyed),
      .mask_ctrl_keying              (mask_ctrl_keying)
  );

  apy_msk_core #(
      .LANES(LANES)
  ) u_core (
      .clk                           (clk),
      .rst_n                         (sync_unit_rst_n[RESET_CORE]),
      .ctrl_core_job_valid           (ctrl_core_job_valid),
      .core_ctrl_job_ready           (core_ctrl_job_ready),
      .ctrl_core_job                 (ctrl_core_job),
      .ctrl_core_job_share_misaligned(ctrl_core_job_share_misaligned),
      .core_ctrl_end_valid           (core_ctrl_end_valid),
      .ctrl_core_end_ready           (ctrl_core_end_ready),
      .core_ctrl_end                 (core_ctrl_end),
      .ctrl_core_abort_valid         (ctrl_core_abort_valid),
      .ctrl_core_abort_job_id        (ctrl_core_abort_job_id),
      .core_ctrl_state               (core_ctrl_state),
      .core_ctrl_key_wait            (core_ctrl_key_wait),
      .core_dma_cmd_valid            (core_dma_cmd_valid),
      .dma_core_cmd_ready            (dma_core_cmd_ready),
      .core_dma_cmd                  (core_dma_cmd),
      .core_dma_seed_valid           (core_dma_seed_valid),
      .dma_core_seed_ready           (dma_core_seed_ready),
      .core_dma_seed                 (core_dma_seed),
      .core_dma_abort_valid          (core_dma_abort_valid),
      .core_dma_abort_job_id         (core_dma_abort_job_id),
      .dma_core_abort_done           (dma_core_abort_done),
      .dma_core_bus_error            (dma_core_bus_error),
      .dma_core_req_flit             (dma_core_req_flit),
      .dma_core_req_valid            (dma_core_req_valid),
      .core_dma_land_credit          (core_dma_land_credit),
      .core_dma_rsp_flit             (core_dma_rsp_flit),
      .core_dma_rsp_valid            (core_dma_rsp_valid),
      .dma_core_rsp_credit           (dma_core_rsp_credit),
      .core_mask_job_start           (core_mask_job_start),
      .core_mask_q                   (core_mask_q),
      .core_mask_take                (core_mask_take),
      .mask_core_masks               (mask_core_masks),
      .mask_core_keyed               (mask_ctrl_keyed)
  );

  apy_msk_mask #(
      .LANES(LANES)
  ) u_mask (
      .clk          (clk),
      .rst_n        (sync_unit_rst_n[RESET_MASK]),
      .entropy_valid(entropy_valid),
      .entropy_ready(mask_entropy_ready),
      .entropy_data (entropy_data),
      .rekey        (ctrl_mask_rekey),
      .keyed        (mask_ctrl_keyed),
      .keying       (mask_ctrl_keying),
      .job_start    (core_mask_job_start),
      .job_q        (core_mask_q),
      .take         (core_mask_take),
      .mask_valid   (mask_core_valid),
      .masks        (mask_core_masks)
  );

  apy_msk_dma u_dma (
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
      .ctrl_dma_ctl_valid   (ctrl_dma_ctl_valid),
      .dma_ctrl_ctl_ready   (dma_ctrl_ctl_ready),
      .ctrl_dma_ctl         (ctrl_dma_ctl),
      .dma_ctrl_rsp_valid   (dma_ctrl_rsp_valid),
      .dma_ctrl_rsp         (dma_ctrl_rsp),
      .ctrl_dma_share_offset(ctrl_dma_share_offset),
      .ctrl_dma_job_halt    (ctrl_dma_job_halt),
      .core_dma_cmd_valid   (core_dma_cmd_valid),
      .dma_core_cmd_ready   (dma_core_cmd_ready),
      .core_dma_cmd         (core_dma_cmd),
      .core_dma_seed_valid  (core_dma_seed_valid),
      .dma_core_seed_ready  (dma_core_seed_ready),
      .core_dma_seed        (core_dma_seed),
      .core_dma_abort_valid (core_dma_abort_valid),
      .core_dma_abort_job_id(core_dma_abort_job_id),
      .dma_core_abort_done  (dma_core_abort_done),
      .dma_core_bus_error   (dma_core_bus_error),
      .dma_core_req_flit    (dma_core_req_flit),
      .dma_core_req_valid   (dma_core_req_valid),
      .core_dma_land_credit (core_dma_land_credit),
      .core_dma_rsp_flit    (core_dma_rsp_flit),
      .core_dma_rsp_valid   (core_dma_rsp_valid),
      .dma_core_rsp_credit  (dma_core_rsp_credit)
  );

  // Every read has its landing reserved and every write its record, so R and
  // B are taken in every cycle out of reset
  // Port valids and readies from flops are also gated by reset, so that none
  // is offered while reset holds a flop that has not yet seen a clock edge
  assign s_axil_bvalid = rst_n_sync && regs_bvalid;
  assign s_axil_rvalid = rst_n_sync && regs_rvalid;
  assign entropy_ready = sync_unit_rst_n[RESET_MASK] && mask_entropy_ready;
  assign m_axi_rready  = sync_unit_rst_n[RESET_DMA];
  assign m_axi_bready  = sync_unit_rst_n[RESET_DMA];

endmodule
