// RAM of the RNS constant-time proofs: it holds nothing and reads back any value, each instance
// its own, because every RAM under these miters holds secret words only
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
endmodule
