module apy_rns_keyfifo
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned GROUP_W = $clog2(TILE_WORDS / MACS)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // landing, tiles in order
    input  logic                            dma_key_land_valid,
    input  rns_key_land_t                   dma_key_land,
    // read of one row of MACS words, data one cycle later
    input  logic                            mac_key_read_valid,
    input  logic          [ KEY_TILE_W-1:0] mac_key_read_tile,
    input  logic          [    GROUP_W-1:0] mac_key_read_row,
    output logic          [MACS*COEF_W-1:0] key_mac_read_data
);

endmodule
