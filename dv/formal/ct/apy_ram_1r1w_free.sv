// Two-port RAM of the constant-time proof. A scratchpad bank (two-part write mask) holds nothing
// and reads back any value, so each copy of the core sees its own unknown contents. A RAM with one
// mask bit keeps its rows. The mover's landing FIFO has a model of its own
// (apy_ram_1r1w_landing).
module apy_ram_1r1w #(
    parameter int unsigned DEPTH  = 768,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned MASK_W = 2
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [       MASK_W-1:0] write_mask
);

  if (MASK_W == 1) begin : g_stored
    logic [WIDTH-1:0] rows_q[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable && write_mask[0]) rows_q[write_addr] <= write_data;
      if (read_enable) read_data <= rows_q[read_addr];
    end
  end

endmodule
