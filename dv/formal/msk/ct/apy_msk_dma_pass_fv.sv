// The Mask DMA's descriptor path: the response to a control read carries the R beat of two
// cycles before as it came, and every other control response carries zero data. A notice to a
// target port carries nothing but its error bit. Every input is free and the first cycle is a
// reset.
module apy_msk_dma_pass_fv
  import apy_pkg::*;
  import apy_msk_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_axi_awready,
    input logic                        m_axi_wready,
    input logic     [       3:0]       m_axi_bid,
    input logic     [       1:0]       m_axi_bresp,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_arready,
    input logic     [       3:0]       m_axi_rid,
    input logic     [BEAT_W-1:0]       m_axi_rdata,
    input logic     [       1:0]       m_axi_rresp,
    input logic                        m_axi_rlast,
    input logic                        m_axi_rvalid,
    input logic                        ctrl_dma_ctl_valid,
    input ctl_cmd_t                    ctrl_dma_ctl,
    input logic     [       1:0][31:0] ctrl_dma_share_offset,
    input logic     [       1:0]       ctrl_dma_job_halt,
    input logic                        core_dma_cmd_valid,
    input dma_cmd_t                    core_dma_cmd,
    input logic                        core_dma_seed_valid,
    input dma_cmd_t                    core_dma_seed,
    input logic                        core_dma_abort_valid,
    input logic                        core_dma_abort_job_id,
    input logic     [SHARES-1:0]       core_dma_land_credit,
    input flit_t    [SHARES-1:0]       core_dma_rsp_flit,
    input logic     [SHARES-1:0]       core_dma_rsp_valid
);

  logic                  rsp_valid;
  ctl_rsp_t              rsp;
  flit_t    [SHARES-1:0] req_flit;
  logic     [SHARES-1:0] req_valid;

  // Reset in the first cycle
  logic                  first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  apy_msk_dma u_dma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .m_axi_awid           (),
      .m_axi_awaddr         (),
      .m_axi_awlen          (),
      .m_axi_awsize         (),
      .m_axi_awburst        (),
      .m_axi_awcache        (),
      .m_axi_awprot         (),
      .m_axi_awvalid        (),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (),
      .m_axi_wstrb          (),
      .m_axi_wlast          (),
      .m_axi_wvalid         (),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_arid           (),
      .m_axi_araddr         (),
      .m_axi_arlen          (),
      .m_axi_arsize         (),
      .m_axi_arburst        (),
      .m_axi_arcache        (),
      .m_axi_arprot         (),
      .m_axi_arvalid        (),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .ctrl_dma_ctl_valid   (ctrl_dma_ctl_valid),
      .dma_ctrl_ctl_ready   (),
      .ctrl_dma_ctl         (ctrl_dma_ctl),
      .dma_ctrl_rsp_valid   (rsp_valid),
      .dma_ctrl_rsp         (rsp),
      .ctrl_dma_share_offset(ctrl_dma_share_offset),
      .ctrl_dma_job_halt    (ctrl_dma_job_halt),
      .core_dma_cmd_valid   (core_dma_cmd_valid),
      .dma_core_cmd_ready   (),
      .core_dma_cmd         (core_dma_cmd),
      .core_dma_seed_valid  (core_dma_seed_valid),
      .dma_core_seed_ready  (),
      .core_dma_seed        (core_dma_seed),
      .core_dma_abort_valid (core_dma_abort_valid),
      .core_dma_abort_job_id(core_dma_abort_job_id),
      .dma_core_abort_done  (),
      .dma_core_bus_error   (),
      .dma_core_req_flit    (req_flit),
      .dma_core_req_valid   (req_valid),
      .core_dma_land_credit (core_dma_land_credit),
      .core_dma_rsp_flit    (core_dma_rsp_flit),
      .core_dma_rsp_valid   (core_dma_rsp_valid),
      .dma_core_rsp_credit  ()
  );

  // R beats of the last two cycles
  logic [1:0] rvalid_q;
  logic [1:0][BEAT_W-1:0] rdata_q;

  always_ff @(posedge clk) begin
    rvalid_q <= {rvalid_q[0], m_axi_rvalid};
    rdata_q  <= {rdata_q[0], m_axi_rdata};
  end

  always_comb begin
    if (!first_cycle_q && u_dma.rd_ctl_rsp_valid) begin
      assert (rvalid_q[1] && (u_dma.rd_ctl_rsp.data == rdata_q[1]));
    end
    if (rsp_valid && !u_dma.rd_ctl_rsp_valid) assert (rsp.data == '0);
    for (int unsigned s = 0; s < SHARES; s++) begin
      if (req_valid[s] && (req_flit[s].hdr.ftype == FLIT_NOTICE)) begin
        assert (req_flit[s].data[BEAT_W-1:1] == '0);
      end
    end
  end

endmodule
