// Checker of the AXI4-Lite register port, bound into apy_host_regs
// Some ports are whole structs of which the checker reads a few fields, and
// rst_n is read both by asynchronous flops and by the properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_host_sva
  import apy_pkg::*;
  import apy_host_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic         [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                           s_axil_awvalid,
    input logic                           s_axil_awready,
    input logic         [           31:0] s_axil_wdata,
    input logic                           s_axil_wvalid,
    input logic                           s_axil_wready,
    input logic         [            1:0] s_axil_bresp,
    input logic                           s_axil_bvalid,
    input logic                           s_axil_bready,
    input logic         [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                           s_axil_arvalid,
    input logic                           s_axil_arready,
    input logic         [           31:0] s_axil_rdata,
    input logic         [            1:0] s_axil_rresp,
    input logic                           s_axil_rvalid,
    input logic                           s_axil_rready,
    input logic                           irq,
    input logic         [    2*RINGS-1:0] irq_status_q,
    input logic         [    2*RINGS-1:0] irq_enable_q,
    input logic         [      RINGS-1:0] regs_disp_enable_set,
    input logic         [      RINGS-1:0] regs_disp_enable_clear,
    input logic         [      RINGS-1:0] regs_disp_abort,
    input logic                           regs_disp_release_valid,
    input ring_status_t [      RINGS-1:0] disp_regs_ring_status
);

  // Transfers open on each channel
  logic [1:0] writes_open_q;
  logic [1:0] data_open_q;
  logic [1:0] reads_open_q;
  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;
  logic       ar_fire;
  logic       r_fire;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
      data_open_q   <= '0;
      reads_open_q  <= '0;
    end else begin
      writes_open_q <= writes_open_q + 2'(aw_fire) - 2'(b_fire);
      data_open_q   <= data_open_q + 2'(w_fire) - 2'(b_fire);
      reads_open_q  <= reads_open_q + 2'(ar_fire) - 2'(r_fire);
    end
  end

  // Quiet in reset
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("AXI4-Lite port active in reset");

  // Manager side holds its requests
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("AW dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("W dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("AR dropped or changed before its handshake");

  // Responses held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("B dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("R dropped or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid -> s_axil_bresp == 2'b00) && (s_axil_rvalid -> s_axil_rresp == 2'b00))
  else $error("response other than OKAY");

  // One write and one read at a time
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_open_q <= 2'd1 && data_open_q <= 2'd1 && reads_open_q <= 2'd1)
  else $error("more than one transfer open on a channel");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> writes_open_q == 2'd1 && data_open_q == 2'd1)
  else $error("B without its address and data");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open_q == 2'd1)
  else $error("R without its address");

  // Interrupt line follows the enabled status bits
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("irq differs from IRQ_STATUS & IRQ_ENABLE");

  // Ring commands only from the states that allow them
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_disp_enable_set[ring] |->
        !disp_regs_ring_status[ring].enabled && disp_regs_ring_status[ring].idle)
    else $error("ring %0d enabled while enabled or busy", ring);

    assert property (@(posedge clk) disable iff (!rst_n)
        regs_disp_abort[ring] |->
        disp_regs_ring_status[ring].enabled && !disp_regs_ring_status[ring].aborting)
    else $error("ring %0d aborted while disabled or aborting", ring);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {regs_disp_enable_set[ring], regs_disp_enable_clear[ring], regs_disp_abort[ring]}
    ))
    else $error("ring %0d got two commands at once", ring);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      regs_disp_release_valid |=> !regs_disp_release_valid)
  else $error("release commands in consecutive cycles");

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind apy_host_regs apy_host_sva u_host_sva (.*);
