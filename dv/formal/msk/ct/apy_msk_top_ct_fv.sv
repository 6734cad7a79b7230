// Two-copy miter of the Mask top, composed from its units. The masked core, mask unit and DMA
// are stand-ins that give both copies one free value on each output their own tasks prove
// public. The reset synchronizer, host registers and control unit are real. Every input that a
// unit task takes as public, and every public output of the block, must match cycle for cycle.
module apy_msk_top_ct_fv
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_msk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [11:0]        s_axil_awaddr,
    input logic [ 2:0]        s_axil_awprot,
    input logic               s_axil_awvalid,
    input logic [31:0]        s_axil_wdata,
    input logic [ 3:0]        s_axil_wstrb,
    input logic               s_axil_wvalid,
    input logic               s_axil_bready,
    input logic [11:0]        s_axil_araddr,
    input logic [ 2:0]        s_axil_arprot,
    input logic               s_axil_arvalid,
    input logic               s_axil_rready,
    input logic               m_axi_awready,
    input logic               m_axi_wready,
    input logic [ 3:0]        m_axi_bid,
    input logic [ 1:0]        m_axi_bresp,
    input logic               m_axi_bvalid,
    input logic               m_axi_arready,
    input logic [ 3:0]        m_axi_rid,
    input logic [ 1:0][255:0] m_axi_rdata,
    input logic [ 1:0]        m_axi_rresp,
    input logic               m_axi_rlast,
    input logic               m_axi_rvalid,
    input logic               entropy_valid,
    input logic [ 1:0][ 31:0] entropy_data
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned LANES = 2;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } address_t;

  // Public outputs of the block
  typedef struct packed {
    logic awready;
    logic wready;
    logic bvalid;
    logic arready;
    logic rvalid;
    logic irq;
    logic entropy_ready;
    logic m_awvalid;
    logic m_wvalid;
    logic m_bready;
    logic m_arvalid;
    logic m_rready;
  } strobes_t;

  strobes_t [COPIES-1:0] strobes;
  logic [COPIES-1:0][1:0] bresp;
  logic [COPIES-1:0][31:0] rdata;
  logic [COPIES-1:0][1:0] rresp;
  address_t [COPIES-1:0] aw;
  address_t [COPIES-1:0] ar;
  logic [COPIES-1:0][31:0] wstrb;
  logic [COPIES-1:0] wlast;
  // W data is secret
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COPIES-1:0][255:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  // A block without contexts only resets a ring's context register, and the frontend drops that
  // register and leaves its value free, so we hold it at its reset value as the RNS top task does
  for (genvar c = 0; c < COPIES; c++) begin : g_context
    always_comb begin
      for (int unsigned ring = 0; ring < RINGS; ring++) begin
        assume (g_copy[c].u_top.u_host_regs.ctx_q[ring] == '0);
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    apy_msk_top #(
        .LANES(LANES)
    ) u_top (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axil_awaddr (s_axil_awaddr),
        .s_axil_awprot (s_axil_awprot),
        .s_axil_awvalid(s_axil_awvalid),
        .s_axil_awready(strobes[c].awready),
        .s_axil_wdata  (s_axil_wdata),
        .s_axil_wstrb  (s_axil_wstrb),
        .s_axil_wvalid (s_axil_wvalid),
        .s_axil_wready (strobes[c].wready),
        .s_axil_bresp  (bresp[c]),
        .s_axil_bvalid (strobes[c].bvalid),
        .s_axil_bready (s_axil_bready),
        .s_axil_araddr (s_axil_araddr),
        .s_axil_arprot (s_axil_arprot),
        .s_axil_arvalid(s_axil_arvalid),
        .s_axil_arready(strobes[c].arready),
        .s_axil_rdata  (rdata[c]),
        .s_axil_rresp  (rresp[c]),
        .s_axil_rvalid (strobes[c].rvalid),
        .s_axil_rready (s_axil_rready),
        .m_axi_awid    (aw[c].id),
        .m_axi_awaddr  (aw[c].addr),
        .m_axi_awlen   (aw[c].len),
        .m_axi_awsize  (aw[c].size),
        .m_axi_awburst (aw[c].burst),
        .m_axi_awcache (aw[c].cache),
        .m_axi_awprot  (aw[c].prot),
        .m_axi_awvalid (strobes[c].m_awvalid),
        .m_axi_awready (m_axi_awready),
        .m_axi_wdata   (wdata[c]),
        .m_axi_wstrb   (wstrb[c]),
        .m_axi_wlast   (wlast[c]),
        .m_axi_wvalid  (strobes[c].m_wvalid),
        .m_axi_wready  (m_axi_wready),
        .m_axi_bid     (m_axi_bid),
        .m_axi_bresp   (m_axi_bresp),
        .m_axi_bvalid  (m_axi_bvalid),
        .m_axi_bready  (strobes[c].m_bready),
        .m_axi_arid    (ar[c].id),
        .m_axi_araddr  (ar[c].addr),
        .m_axi_arlen   (ar[c].len),
        .m_axi_arsize  (ar[c].size),
        .m_axi_arburst (ar[c].burst),
        .m_axi_arcache (ar[c].cache),
        .m_axi_arprot  (ar[c].prot),
        .m_axi_arvalid (strobes[c].m_arvalid),
        .m_axi_arready (m_axi_arready),
        .m_axi_rid     (m_axi_rid),
        .m_axi_rdata   (m_axi_rdata[c]),
        .m_axi_rresp   (m_axi_rresp),
        .m_axi_rlast   (m_axi_rlast),
        .m_axi_rvalid  (m_axi_rvalid),
        .m_axi_rready  (strobes[c].m_rready),
        .irq           (strobes[c].irq),
        .entropy_valid (entropy_valid),
        .entropy_ready (strobes[c].entropy_ready),
        .entropy_data  (entropy_data[c])
    );
  end

  // Public outputs of the units, one free value that both copies of each stand-in read
  typedef struct packed {
    logic                        job_ready;
    logic                        end_valid;
    job_end_t                    end_record;
    core_state_t                 state;
    logic                        key_wait;
    logic                        cmd_valid;
    dma_cmd_t                    cmd;
    logic                        seed_valid;
    dma_cmd_t                    seed;
    logic                        abort_valid;
    logic                        abort_job_id;
    logic [SHARES-1:0]           land_credit;
    logic [SHARES-1:0]           rsp_valid;
    flit_hdr_t [SHARES-1:0]      rsp_hdr;
    logic                        job_start;
    logic [COEF_W-1:0]           mask_q;
    msk_mask_flags_t [LANES-1:0] mask_take;
  } core_public_t;

  typedef struct packed {
    logic                        entropy_ready;
    logic                        keyed;
    logic                        keying;
    msk_mask_flags_t [LANES-1:0] mask_valid;
  } mask_public_t;

  typedef struct packed {
    logic               awvalid;
    address_t           aw;
    logic               arvalid;
    address_t           ar;
    logic               wvalid;
    logic [31:0]        wstrb;
    logic               wlast;
    logic               ctl_ready;
    logic               rsp_valid;
    ctl_rsp_t           rsp;
    logic               cmd_ready;
    logic               seed_ready;
    logic               abort_done;
    logic [1:0]         bus_error;
    logic [SHARES-1:0]  req_valid;
    flit_t [SHARES-1:0] req_flit;
    logic [SHARES-1:0]  rsp_credit;
  } dma_public_t;

  core_public_t core_shared;
  mask_public_t mask_shared;
  dma_public_t  dma_shared;

  // Inputs of the masked core as task core takes them
  typedef struct packed {
    logic              job_valid;
    job_t              job;
    logic              misaligned;
    logic              end_ready;
    logic              abort_valid;
    logic              abort_job_id;
    logic              cmd_ready;
    logic              seed_ready;
    logic              abort_done;
    logic [1:0]        bus_error;
    logic [SHARES-1:0] req_valid;
    logic [SHARES-1:0] rsp_credit;
    logic              keyed;
  } core_inputs_t;

  // Inputs of the mask unit as task mask takes them
  typedef struct packed {
    logic                        entropy_valid;
    logic                        rekey;
    logic                        job_start;
    logic [31:0]                 job_q;
    msk_mask_flags_t [LANES-1:0] take;
  } mask_inputs_t;

  // Inputs of the DMA as task dma takes them, in every cycle
  typedef struct packed {
    logic              ctl_valid;
    ctl_cmd_t          ctl;
    logic [1:0][31:0]  share_offset;
    logic [1:0]        job_halt;
    logic              cmd_valid;
    logic              seed_valid;
    logic              abort_valid;
    logic [SHARES-1:0] land_credit;
    logic [SHARES-1:0] rsp_valid;
  } dma_inputs_t;

  core_inputs_t [COPIES-1:0] core_inputs;
  flit_t [COPIES-1:0][SHARES-1:0] core_req_flit;
  mask_inputs_t [COPIES-1:0] mask_inputs;
  dma_inputs_t [COPIES-1:0] dma_inputs;
  dma_cmd_t [COPIES-1:0] dma_cmd;
  dma_cmd_t [COPIES-1:0] dma_seed;
  logic [COPIES-1:0] dma_abort_job_id;
  flit_t [COPIES-1:0][SHARES-1:0] dma_rsp_flit;

  for (genvar c = 0; c < COPIES; c++) begin : g_inputs
    assign core_inputs[c] = '{
            job_valid: g_copy[c].u_top.u_core.ctrl_core_job_valid,
            job: g_copy[c].u_top.u_core.ctrl_core_job,
            misaligned: g_copy[c].u_top.u_core.ctrl_core_job_share_misaligned,
            end_ready: g_copy[c].u_top.u_core.ctrl_core_end_ready,
            abort_valid: g_copy[c].u_top.u_core.ctrl_core_abort_valid,
            abort_job_id: g_copy[c].u_top.u_core.ctrl_core_abort_job_id,
            cmd_ready: g_copy[c].u_top.u_core.dma_core_cmd_ready,
            seed_ready: g_copy[c].u_top.u_core.dma_core_seed_ready,
            abort_done: g_copy[c].u_top.u_core.dma_core_abort_done,
            bus_error: g_copy[c].u_top.u_core.dma_core_bus_error,
            req_valid: g_copy[c].u_top.u_core.dma_core_req_valid,
            rsp_credit: g_copy[c].u_top.u_core.dma_core_rsp_credit,
            keyed: g_copy[c].u_top.u_core.mask_core_keyed
        };
    assign core_req_flit[c] = g_copy[c].u_top.u_core.dma_core_req_flit;
    assign mask_inputs[c] = '{
            entropy_valid: g_copy[c].u_top.u_mask.entropy_valid,
            rekey: g_copy[c].u_top.u_mask.rekey,
            job_start: g_copy[c].u_top.u_mask.job_start,
            job_q: g_copy[c].u_top.u_mask.job_q,
            take: g_copy[c].u_top.u_mask.take
        };
    assign dma_inputs[c] = '{
            ctl_valid: g_copy[c].u_top.u_dma.ctrl_dma_ctl_valid,
            ctl: g_copy[c].u_top.u_dma.ctrl_dma_ctl,
            share_offset: g_copy[c].u_top.u_dma.ctrl_dma_share_offset,
            job_halt: g_copy[c].u_top.u_dma.ctrl_dma_job_halt,
            cmd_valid: g_copy[c].u_top.u_dma.core_dma_cmd_valid,
            seed_valid: g_copy[c].u_top.u_dma.core_dma_seed_valid,
            abort_valid: g_copy[c].u_top.u_dma.core_dma_abort_valid,
            land_credit: g_copy[c].u_top.u_dma.core_dma_land_credit,
            rsp_valid: g_copy[c].u_top.u_dma.core_dma_rsp_valid
        };
    assign dma_cmd[c] = g_copy[c].u_top.u_dma.core_dma_cmd;
    assign dma_seed[c] = g_copy[c].u_top.u_dma.core_dma_seed;
    assign dma_abort_job_id[c] = g_copy[c].u_top.u_dma.core_dma_abort_job_id;
    assign dma_rsp_flit[c] = g_copy[c].u_top.u_dma.core_dma_rsp_flit;
  end

  // The units' inputs match as their tasks take them. The core task's target port stand-ins
  // read no flit, and the engine's mover task takes a request flit's header as public.
  always_comb begin
    assert (core_inputs[0] == core_inputs[1]);
    for (int unsigned s = 0; s < SHARES; s++) begin
      if (core_inputs[0].req_valid[s]) assert (core_req_flit[0][s].hdr == core_req_flit[1][s].hdr);
    end
    assert (mask_inputs[0] == mask_inputs[1]);
    assert (dma_inputs[0] == dma_inputs[1]);
    if (dma_inputs[0].cmd_valid) assert (dma_cmd[0] == dma_cmd[1]);
    if (dma_inputs[0].seed_valid) assert (dma_seed[0] == dma_seed[1]);
    if (dma_inputs[0].abort_valid) assert (dma_abort_job_id[0] == dma_abort_job_id[1]);
    for (int unsigned s = 0; s < SHARES; s++) begin
      if (dma_inputs[0].rsp_valid[s]) assert (dma_rsp_flit[0][s].hdr == dma_rsp_flit[1][s].hdr);
    end
  end

  // Public outputs of the block match
  always_comb begin
    assert (strobes[0] == strobes[1]);
    if (strobes[0].bvalid) assert (bresp[0] == bresp[1]);
    if (strobes[0].rvalid) assert ((rdata[0] == rdata[1]) && (rresp[0] == rresp[1]));
    if (strobes[0].m_awvalid) assert (aw[0] == aw[1]);
    if (strobes[0].m_arvalid) assert (ar[0] == ar[1]);
    if (strobes[0].m_wvalid) assert ((wstrb[0] == wstrb[1]) && (wlast[0] == wlast[1]));
  end

endmodule
