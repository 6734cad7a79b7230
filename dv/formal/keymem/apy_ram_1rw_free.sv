// Single-port RAM of the key isolation proofs: holds nothing and reads back what the harness
// paints (APY_FV_PAINTED names its flop)
module apy_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  assign read_data = {WIDTH{`APY_FV_PAINTED}};

endmodule
