// Banked scratchpad of one core, eight banks of 768 words of 64 bits with one
// read and one write port each. On every bank and port the compute pipeline
// wins, and a mover request is granted in a cycle the compute pipeline leaves
// that port free. Read data of either reader comes out of a register two
// cycles after the access. A read of a row in the cycle it is written returns
// the row's old contents.
module apy_spad (
    input  logic             clk,
    input  logic             rst_n,
    // compute pipeline, one access per bank and port, always granted
    input  logic [7:0]       exec_spad_rd_en,
    input  logic [7:0][ 9:0] exec_spad_rd_row,
    input  logic [7:0]       exec_spad_wr_en,
    input  logic [7:0][ 9:0] exec_spad_wr_row,
    input  logic [7:0][63:0] exec_spad_wr_data,
    input  logic [7:0][ 1:0] exec_spad_wr_mask,
    // movers, granted per bank when the compute pipeline leaves the port free
    input  logic [7:0]       mover_spad_rd_req,
    input  logic [7:0][ 9:0] mover_spad_rd_row,
    output logic [7:0]       spad_mover_rd_grant,
    input  logic [7:0]       mover_spad_wr_req,
    input  logic [7:0][ 9:0] mover_spad_wr_row,
    input  logic [7:0][63:0] mover_spad_wr_data,
    output logic [7:0]       spad_mover_wr_grant,
    // read data of either reader, SPAD_RD_LATENCY cycles after the access
    output logic [7:0][63:0] spad_rd_data
);

  import apy_pkg::*;

  localparam int unsigned BANKS = SPAD_BANKS;

  logic [BANKS-1:0] read_enable;
  logic [BANKS-1:0][SPAD_ROW_W-1:0] read_row;
  logic [BANKS-1:0] write_enable;
  logic [BANKS-1:0][SPAD_ROW_W-1:0] write_row;
  logic [BANKS-1:0][WORD_W-1:0] write_data;
  logic [BANKS-1:0][1:0] write_mask;
  logic [BANKS-1:0][WORD_W-1:0] ram_data;
  logic [BANKS-1:0] read_done_q;
  logic [BANKS-1:0][WORD_W-1:0] read_data_q;

  // Port sharing
  assign spad_mover_rd_grant = mover_spad_rd_req & ~exec_spad_rd_en;
  assign spad_mover_wr_grant = mover_spad_wr_req & ~exec_spad_wr_en;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign read_enable[b] = exec_spad_rd_en[b] || mover_spad_rd_req[b];
    assign read_row[b] = exec_spad_rd_en[b] ? exec_spad_rd_row[b] : mover_spad_rd_row[b];
    assign write_enable[b] = exec_spad_wr_en[b] || mover_spad_wr_req[b];
    assign write_row[b] = exec_spad_wr_en[b] ? exec_spad_wr_row[b] : mover_spad_wr_row[b];
    assign write_data[b] = exec_spad_wr_en[b] ? exec_spad_wr_data[b] : mover_spad_wr_data[b];
    assign write_mask[b] = exec_spad_wr_en[b] ? exec_spad_wr_mask[b] : 2'b11;

    apy_ram_1r1w #(
        .DEPTH (SPAD_ROWS),
        .WIDTH (WORD_W),
        .MASK_W(2)
    ) u_ram (
        .clk         (clk),
        .read_enable (read_enable[b]),
        .read_addr   (read_row[b]),
        .read_data   (ram_data[b]),
        .write_enable(write_enable[b]),
        .write_addr  (write_row[b]),
        .write_data  (write_data[b]),
        .write_mask  (write_mask[b])
    );
  end

  // Output register, loaded the cycle after a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= '0;
    end else begin
      read_done_q <= read_enable;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (read_done_q[b]) read_data_q[b] <= ram_data[b];
    end
  end

  assign spad_rd_data = read_data_q;

endmodule
