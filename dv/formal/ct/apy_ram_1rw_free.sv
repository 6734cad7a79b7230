// Single-port RAM of the constant-time proof: holds nothing and reads back any value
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
endmodule
