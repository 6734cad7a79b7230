module apy_rns_mac
  import apy_pkg::*;
  import apy_rns_pkg::*;
#(
    parameter int unsigned MACS = 16,
    parameter int unsigned TILE_ROW_WORDS = (MACS > 16) ? MACS : 16,
    parameter int unsigned TILE_ROW_SEL_W = $clog2(TILE_WORDS / TILE_ROW_WORDS),
    parameter int unsigned GROUP_W = $clog2(TILE_WORDS / MACS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // block operations
    input  logic                                ctrl_mac_op_valid,
    output logic                                mac_ctrl_op_ready,
    input  rns_op_t                             ctrl_mac_op,
    output logic                                mac_ctrl_job_done_valid,
    output logic    [                JOB_W-1:0] mac_ctrl_job_done_job,
    output logic    [              TERMS_W-1:0] mac_ctrl_tiles_freed,
    output logic                                mac_ctrl_key_freed,
    // landing
    input  logic                                dma_mac_tile_landed,
    input  logic                                dma_mac_key_landed,
    output logic                                mac_dma_rhold,
    // tile buffer
    output logic                                mac_tile_read_valid,
    output logic    [              BLOCK_W-1:0] mac_tile_read_block,
    output logic    [       TILE_ROW_SEL_W-1:0] mac_tile_read_row,
    input  logic    [TILE_ROW_WORDS*COEF_W-1:0] tile_mac_read_data,
    output logic                                mac_tile_wb_valid,
    output logic    [              BLOCK_W-1:0] mac_tile_wb_block,
    output logic    [       TILE_ROW_SEL_W-1:0] mac_tile_wb_row,
    output logic    [TILE_ROW_WORDS*COEF_W-1:0] mac_tile_wb_data,
    // key FIFO
    output logic                                mac_key_read_valid,
    output logic    [           KEY_TILE_W-1:0] mac_key_read_tile,
    output logic    [              GROUP_W-1:0] mac_key_read_row,
    input  logic    [          MACS*COEF_W-1:0] key_mac_read_data,
    // table store
    output logic                                mac_table_read_valid,
    output logic                                mac_table_read_slot,
    output logic    [          TABLE_ROW_W-1:0] mac_table_read_row,
    input  logic    [               BEAT_W-1:0] table_mac_read_data,
    // output buffer
    output logic                                mac_obuf_write_valid,
    output logic    [              GROUP_W-1:0] mac_obuf_write_row,
    output logic                                mac_obuf_write_last,
    output logic    [          MACS*COEF_W-1:0] mac_obuf_write_data,
    input  logic                                obuf_mac_freed,
    // lanes take a term in this cycle
    output logic                                mac_lanes_busy
);

endmodule
