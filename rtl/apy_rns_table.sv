module apy_rns_table
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // landing
    input  logic                               dma_table_land_valid,
    input  rns_table_land_t                    dma_table_land,
    // check
    input  logic                               ctrl_table_check_valid,
    input  rns_table_check_t                   ctrl_table_check,
    output logic                               table_ctrl_checked_valid,
    output logic                               table_ctrl_checked_slot,
    output logic                               table_ctrl_checked_error,
    // MAC array read, data one cycle later
    input  logic                               mac_table_read_valid,
    input  logic                               mac_table_read_slot,
    input  logic             [TABLE_ROW_W-1:0] mac_table_read_row,
    output logic             [     BEAT_W-1:0] table_mac_read_data
);

endmodule
