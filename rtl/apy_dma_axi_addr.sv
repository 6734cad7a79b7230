// AXI address channel of the DMA, one burst held in a register until its handshake
module apy_dma_axi_addr
  import apy_dma_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // next burst in issue order
    input  logic                   head_valid,
    input  logic [     SLOT_W-1:0] head_slot,
    input  logic [HOST_BEAT_W-1:0] head_host_beat,
    input  logic [BURST_LEN_W-1:0] head_len,
    output logic                   head_pop,
    // AXI4 address channel
    output logic [            3:0] axi_id,
    output logic [           63:0] axi_addr,
    output logic [            7:0] axi_len,
    output logic [            2:0] axi_size,
    output logic [            1:0] axi_burst,
    output logic [            3:0] axi_cache,
    output logic [            2:0] axi_prot,
    output logic                   axi_valid,
    input  logic                   axi_ready
);

  logic                   valid_q;
  logic [     SLOT_W-1:0] id_q;
  logic [HOST_BEAT_W-1:0] beat_q;
  logic [BURST_LEN_W-1:0] len_q;

  assign head_pop = head_valid && (!valid_q || axi_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      id_q    <= '0;
      beat_q  <= '0;
      len_q   <= '0;
    end else if (head_pop) begin
      valid_q <= 1'b1;
      id_q    <= head_slot;
      beat_q  <= head_host_beat;
      len_q   <= head_len;
    end else if (axi_ready) begin
      valid_q <= 1'b0;
    end
  end

  // 32-byte INCR beats, normal non-cacheable bufferable, unprivileged secure data
  assign axi_id    = id_q;
  assign axi_addr  = {beat_q, BEAT_BYTES_W'(0)};
  assign axi_len   = 8'(len_q - 1'b1);
  assign axi_size  = 3'd5;
  assign axi_burst = 2'b01;
  assign axi_cache = 4'b0011;
  assign axi_prot  = 3'b000;
  assign axi_valid = valid_q;

endmodule
