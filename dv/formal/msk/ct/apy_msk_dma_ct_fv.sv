// Two-copy miter of the Mask DMA: the same commands, stops, handshakes, responses and flit
// headers while they are valid, each copy its own R data on every beat and its own store data
// from the target ports.
// Every valid, ready, credit and address, every response header and every flit header must
// match cycle for cycle.
module apy_msk_dma_ct_fv
  import apy_pkg::*;
  import apy_msk_pkg::*;
#(
    // Outputs compared, so that the miter can be split: AR, the control port and the core's
    // handshakes, the target ports' requests, or AW, W and the response credits
    parameter bit READ_SIDE  = 1'b1,
    parameter bit TARGET     = 1'b1,
    parameter bit WRITE_SIDE = 1'b1
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           m_axi_awready,
    input logic                                           m_axi_wready,
    input logic      [       3:0]                         m_axi_bid,
    input logic      [       1:0]                         m_axi_bresp,
    input logic                                           m_axi_bvalid,
    input logic                                           m_axi_arready,
    input logic      [       3:0]                         m_axi_rid,
    input logic      [       1:0][BEAT_W-1:0]             m_axi_rdata,
    input logic      [       1:0]                         m_axi_rresp,
    input logic                                           m_axi_rlast,
    input logic                                           m_axi_rvalid,
    input logic                                           ctrl_dma_ctl_valid,
    input ctl_cmd_t                                       ctrl_dma_ctl,
    input logic      [       1:0][      31:0]             ctrl_dma_share_offset,
    input logic      [       1:0]                         ctrl_dma_job_halt,
    input logic                                           core_dma_cmd_valid,
    input dma_cmd_t                                       core_dma_cmd,
    input logic                                           core_dma_seed_valid,
    input dma_cmd_t                                       core_dma_seed,
    input logic                                           core_dma_abort_valid,
    input logic                                           core_dma_abort_job_id,
    input logic      [SHARES-1:0]                         core_dma_land_credit,
    input flit_hdr_t [SHARES-1:0]                         core_dma_rsp_hdr,
    input logic      [       1:0][SHARES-1:0][BEAT_W-1:0] core_dma_rsp_data,
    input logic      [SHARES-1:0]                         core_dma_rsp_valid,
    // What the core's task leaves unchecked while its valid is low, free per copy
    input dma_cmd_t  [       1:0]                         core_dma_cmd_own,
    input dma_cmd_t  [       1:0]                         core_dma_seed_own,
    input logic      [       1:0]                         core_dma_abort_job_id_own,
    input flit_hdr_t [       1:0][SHARES-1:0]             core_dma_rsp_hdr_own
);

  localparam int unsigned COPIES = 2;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  cache;
    logic [2:0]  prot;
  } address_t;

  address_t [COPIES-1:0] aw;
  address_t [COPIES-1:0] ar;
  logic [COPIES-1:0] awvalid;
  logic [COPIES-1:0] arvalid;
  logic [COPIES-1:0] wvalid;
  logic [COPIES-1:0] wlast;
  logic [COPIES-1:0][31:0] wstrb;
  logic [COPIES-1:0] ctl_ready;
  logic [COPIES-1:0] rsp_valid;
  ctl_rsp_t [COPIES-1:0] rsp;
  logic [COPIES-1:0] cmd_ready;
  logic [COPIES-1:0] seed_ready;
  logic [COPIES-1:0] abort_done;
  logic [COPIES-1:0][1:0] bus_error;
  flit_t [COPIES-1:0][SHARES-1:0] req_flit;
  logic [COPIES-1:0][SHARES-1:0] req_valid;
  logic [COPIES-1:0][SHARES-1:0] rsp_credit;
  // W data is secret
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COPIES-1:0][BEAT_W-1:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    flit_t [SHARES-1:0] rsp_flit;
    dma_cmd_t cmd;
    dma_cmd_t seed;
    logic abort_job_id;

    for (genvar s = 0; s < SHARES; s++) begin : g_share
      assign rsp_flit[s] = '{
              hdr: core_dma_rsp_valid[s] ? core_dma_rsp_hdr[s] : core_dma_rsp_hdr_own[c][s],
              data: core_dma_rsp_data[c][s]
          };
    end

    assign cmd = core_dma_cmd_valid ? core_dma_cmd : core_dma_cmd_own[c];
    assign seed = core_dma_seed_valid ? core_dma_seed : core_dma_seed_own[c];
    assign abort_job_id = core_dma_abort_valid ? core_dma_abort_job_id :
        core_dma_abort_job_id_own[c];

    apy_msk_dma u_dma (
        .clk                  (clk),
        .rst_n                (rst_n),
        .m_axi_awid           (aw[c].id),
        .m_axi_awaddr         (aw[c].addr),
        .m_axi_awlen          (aw[c].len),
        .m_axi_awsize         (aw[c].size),
        .m_axi_awburst        (aw[c].burst),
        .m_axi_awcache        (aw[c].cache),
        .m_axi_awprot         (aw[c].prot),
        .m_axi_awvalid        (awvalid[c]),
        .m_axi_awready        (m_axi_awready),
        .m_axi_wdata          (wdata[c]),
        .m_axi_wstrb          (wstrb[c]),
        .m_axi_wlast          (wlast[c]),
        .m_axi_wvalid         (wvalid[c]),
        .m_axi_wready         (m_axi_wready),
        .m_axi_bid            (m_axi_bid),
        .m_axi_bresp          (m_axi_bresp),
        .m_axi_bvalid         (m_axi_bvalid),
        .m_axi_arid           (ar[c].id),
        .m_axi_araddr         (ar[c].addr),
        .m_axi_arlen          (ar[c].len),
        .m_axi_arsize         (ar[c].size),
        .m_axi_arburst        (ar[c].burst),
        .m_axi_arcache        (ar[c].cache),
        .m_axi_arprot         (ar[c].prot),
        .m_axi_arvalid        (arvalid[c]),
        .m_axi_arready        (m_axi_arready),
        .m_axi_rid            (m_axi_rid),
        .m_axi_rdata          (m_axi_rdata[c]),
        .m_axi_rresp          (m_axi_rresp),
        .m_axi_rlast          (m_axi_rlast),
        .m_axi_rvalid         (m_axi_rvalid),
        .ctrl_dma_ctl_valid   (ctrl_dma_ctl_valid),
        .dma_ctrl_ctl_ready   (ctl_ready[c]),
        .ctrl_dma_ctl         (ctrl_dma_ctl),
        .dma_ctrl_rsp_valid   (rsp_valid[c]),
        .dma_ctrl_rsp         (rsp[c]),
        .ctrl_dma_share_offset(ctrl_dma_share_offset),
        .ctrl_dma_job_halt    (ctrl_dma_job_halt),
        .core_dma_cmd_valid   (core_dma_cmd_valid),
        .dma_core_cmd_ready   (cmd_ready[c]),
        .core_dma_cmd         (cmd),
        .core_dma_seed_valid  (core_dma_seed_valid),
        .dma_core_seed_ready  (seed_ready[c]),
        .core_dma_seed        (seed),
        .core_dma_abort_valid (core_dma_abort_valid),
        .core_dma_abort_job_id(abort_job_id),
        .dma_core_abort_done  (abort_done[c]),
        .dma_core_bus_error   (bus_error[c]),
        .dma_core_req_flit    (req_flit[c]),
        .dma_core_req_valid   (req_valid[c]),
        .core_dma_land_credit (core_dma_land_credit),
        .core_dma_rsp_flit    (rsp_flit),
        .core_dma_rsp_valid   (core_dma_rsp_valid),
        .dma_core_rsp_credit  (rsp_credit[c])
    );
  end

  // Public outputs match. Response and flit data pass R data on, apart from a notice's error bit.
  always_comb begin
    if (READ_SIDE) begin
      assert (arvalid[0] == arvalid[1]);
      if (arvalid[0]) assert (ar[0] == ar[1]);
      assert (ctl_ready[0] == ctl_ready[1]);
      assert (rsp_valid[0] == rsp_valid[1]);
      if (rsp_valid[0]) begin
        assert ((rsp[0].tag == rsp[1].tag) && (rsp[0].error == rsp[1].error) &&
                (rsp[0].last == rsp[1].last));
      end
      assert (cmd_ready[0] == cmd_ready[1]);
      assert (seed_ready[0] == seed_ready[1]);
      assert (abort_done[0] == abort_done[1]);
      assert (bus_error[0] == bus_error[1]);
    end
    if (TARGET) begin
      assert (req_valid[0] == req_valid[1]);
      for (int unsigned s = 0; s < SHARES; s++) begin
        if (req_valid[0][s]) begin
          assert (req_flit[0][s].hdr == req_flit[1][s].hdr);
          // The rest of a notice's data is zero, which task dma_pass proves
          if (req_flit[0][s].hdr.ftype == FLIT_NOTICE) begin
            assert (req_flit[0][s].data[0] == req_flit[1][s].data[0]);
          end
        end
      end
    end
    if (WRITE_SIDE) begin
      assert (awvalid[0] == awvalid[1]);
      if (awvalid[0]) assert (aw[0] == aw[1]);
      assert (wvalid[0] == wvalid[1]);
      if (wvalid[0]) assert ((wlast[0] == wlast[1]) && (wstrb[0] == wstrb[1]));
      assert (rsp_credit[0] == rsp_credit[1]);
    end
  end

endmodule
