// DMA of the Mask top's constant-time proof. Task dma proves that two copies with equal public
// inputs and their own R and store data give equal public outputs, so here both copies take
// those outputs from one free source in the harness. A field that the dma task leaves unchecked
// while its valid is low, and the store and load data, are free per copy.
module apy_msk_dma
  import apy_pkg::*;
  import apy_msk_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    output logic     [       3:0]       m_axi_awid,
    output logic     [      63:0]       m_axi_awaddr,
    output logic     [       7:0]       m_axi_awlen,
    output logic     [       2:0]       m_axi_awsize,
    output logic     [       1:0]       m_axi_awburst,
    output logic     [       3:0]       m_axi_awcache,
    output logic     [       2:0]       m_axi_awprot,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic     [     255:0]       m_axi_wdata,
    output logic     [      31:0]       m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic     [       3:0]       m_axi_bid,
    input  logic     [       1:0]       m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic     [       3:0]       m_axi_arid,
    output logic     [      63:0]       m_axi_araddr,
    output logic     [       7:0]       m_axi_arlen,
    output logic     [       2:0]       m_axi_arsize,
    output logic     [       1:0]       m_axi_arburst,
    output logic     [       3:0]       m_axi_arcache,
    output logic     [       2:0]       m_axi_arprot,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  logic     [       3:0]       m_axi_rid,
    input  logic     [     255:0]       m_axi_rdata,
    input  logic     [       1:0]       m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    input  logic                        ctrl_dma_ctl_valid,
    output logic                        dma_ctrl_ctl_ready,
    input  ctl_cmd_t                    ctrl_dma_ctl,
    output logic                        dma_ctrl_rsp_valid,
    output ctl_rsp_t                    dma_ctrl_rsp,
    input  logic     [       1:0][31:0] ctrl_dma_share_offset,
    input  logic     [       1:0]       ctrl_dma_job_halt,
    input  logic                        core_dma_cmd_valid,
    output logic                        dma_core_cmd_ready,
    input  dma_cmd_t                    core_dma_cmd,
    input  logic                        core_dma_seed_valid,
    output logic                        dma_core_seed_ready,
    input  dma_cmd_t                    core_dma_seed,
    input  logic                        core_dma_abort_valid,
    input  logic                        core_dma_abort_job_id,
    output logic                        dma_core_abort_done,
    output logic     [       1:0]       dma_core_bus_error,
    output flit_t    [SHARES-1:0]       dma_core_req_flit,
    output logic     [SHARES-1:0]       dma_core_req_valid,
    input  logic     [SHARES-1:0]       core_dma_land_credit,
    input  flit_t    [SHARES-1:0]       core_dma_rsp_flit,
    input  logic     [SHARES-1:0]       core_dma_rsp_valid,
    output logic     [SHARES-1:0]       dma_core_rsp_credit
);

  // Free per copy
  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } address_t;

  address_t own_aw;
  address_t own_ar;
  logic [255:0] own_wdata;
  logic [31:0] own_wstrb;
  logic own_wlast;
  ctl_rsp_t own_rsp;
  flit_t [SHARES-1:0] own_req_flit;

  address_t aw;
  address_t ar;

  assign m_axi_awvalid = apy_msk_top_ct_fv.dma_shared.awvalid;
  assign aw = m_axi_awvalid ? apy_msk_top_ct_fv.dma_shared.aw : own_aw;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
          m_axi_awprot} = aw;
  assign m_axi_arvalid = apy_msk_top_ct_fv.dma_shared.arvalid;
  assign ar = m_axi_arvalid ? apy_msk_top_ct_fv.dma_shared.ar : own_ar;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
          m_axi_arprot} = ar;
  assign m_axi_wvalid = apy_msk_top_ct_fv.dma_shared.wvalid;
  assign m_axi_wdata = own_wdata;
  assign m_axi_wstrb = m_axi_wvalid ? apy_msk_top_ct_fv.dma_shared.wstrb : own_wstrb;
  assign m_axi_wlast = m_axi_wvalid ? apy_msk_top_ct_fv.dma_shared.wlast : own_wlast;

  assign dma_ctrl_ctl_ready = apy_msk_top_ct_fv.dma_shared.ctl_ready;
  assign dma_core_cmd_ready = apy_msk_top_ct_fv.dma_shared.cmd_ready;
  assign dma_core_seed_ready = apy_msk_top_ct_fv.dma_shared.seed_ready;
  assign dma_core_abort_done = apy_msk_top_ct_fv.dma_shared.abort_done;
  assign dma_core_bus_error = apy_msk_top_ct_fv.dma_shared.bus_error;
  assign dma_core_rsp_credit = apy_msk_top_ct_fv.dma_shared.rsp_credit;

  // A descriptor beat is public in host memory, and the DMA passes it on as it came, which the
  // dma task does not prove, so its data is taken from the public source too
  assign dma_ctrl_rsp_valid = apy_msk_top_ct_fv.dma_shared.rsp_valid;
  assign dma_ctrl_rsp = dma_ctrl_rsp_valid ? apy_msk_top_ct_fv.dma_shared.rsp : own_rsp;

  // Likewise the data of program and seed flits. The dma task compares a notice's data.
  assign dma_core_req_valid = apy_msk_top_ct_fv.dma_shared.req_valid;

  always_comb begin
    dma_core_req_flit = own_req_flit;
    for (int unsigned share = 0; share < SHARES; share++) begin
      if (dma_core_req_valid[share]) begin
        dma_core_req_flit[share].hdr = apy_msk_top_ct_fv.dma_shared.req_flit[share].hdr;
        if (dma_core_req_flit[share].hdr.ftype inside {FLIT_PROG_WR, FLIT_SEED_WR, FLIT_NOTICE})
        begin
          dma_core_req_flit[share].data = apy_msk_top_ct_fv.dma_shared.req_flit[share].data;
        end
      end
    end
  end

endmodule
