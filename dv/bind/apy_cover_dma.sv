// Test-plan cover points of the DMA's manager port, bound into apy_dma
module apy_cover_dma
  import apy_dma_pkg::*;
#(
    parameter int unsigned CORES = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,
    input logic             m_axi_arvalid,
    input logic             m_axi_arready,
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    input logic             m_axi_rlast,
    input logic [CORES-1:0] core_dma_abort_valid
);

  localparam int unsigned COUNT_W = 6;

  logic [COUNT_W-1:0] bursts_q;
  logic [COUNT_W-1:0] bursts_next;

  // Bursts in flight, from address accepted to last response
  always_comb begin
    bursts_next = bursts_q;
    if (m_axi_awvalid && m_axi_awready) bursts_next = bursts_next + 1'b1;
    if (m_axi_arvalid && m_axi_arready) bursts_next = bursts_next + 1'b1;
    if (m_axi_bvalid && m_axi_bready) bursts_next = bursts_next - 1'b1;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) bursts_next = bursts_next - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_next;
    end
  end

  // Counted over every core, so the outstanding bursts may belong to another job
  cover_abort_bursts_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) (core_dma_abort_valid != '0) && bursts_q != '0);
  cover_bursts_in_flight_16 :
  cover property (@(posedge clk) disable iff (!rst_n) bursts_q == COUNT_W'(BURST_SLOTS));
  cover_reads_and_writes_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_bvalid);

endmodule

bind apy_dma apy_cover_dma #(
    .CORES(CORES)
) u_cover_dma (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rlast         (m_axi_rlast),
    .core_dma_abort_valid(core_dma_abort_valid)
);
