// Checker of the banked scratchpad
module apy_spad_sva (
    input logic            clk,
    input logic            rst_n,
    input logic [7:0]      exec_spad_rd_en,
    input logic [7:0][9:0] exec_spad_rd_row,
    input logic [7:0]      exec_spad_wr_en,
    input logic [7:0][9:0] exec_spad_wr_row,
    input logic [7:0]      mover_spad_rd_req,
    input logic [7:0][9:0] mover_spad_rd_row,
    input logic [7:0]      spad_mover_rd_grant,
    input logic [7:0]      mover_spad_wr_req,
    input logic [7:0][9:0] mover_spad_wr_row,
    input logic [7:0]      spad_mover_wr_grant,
    input logic [7:0]      read_enable,
    input logic [7:0][9:0] read_row,
    input logic [7:0]      write_enable,
    input logic [7:0][9:0] write_row
);

  import apy_pkg::*;

  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    // A mover is granted a port exactly when it asks and the compute
    // pipeline leaves the port free
    assert property (@(posedge clk) disable iff (!rst_n) spad_mover_rd_grant[b] ==
                     (mover_spad_rd_req[b] && !exec_spad_rd_en[b]))
    else $error("spad: read grant of bank %0d against the port's use", b);

    assert property (@(posedge clk) disable iff (!rst_n) spad_mover_wr_grant[b] ==
                     (mover_spad_wr_req[b] && !exec_spad_wr_en[b]))
    else $error("spad: write grant of bank %0d against the port's use", b);

    // Rows inside the bank
    assert property (@(posedge clk) disable iff (!rst_n) exec_spad_rd_en[b] |->
                     (exec_spad_rd_row[b] < SPAD_ROWS))
    else $error("spad: compute read row %0d out of range", exec_spad_rd_row[b]);

    assert property (@(posedge clk) disable iff (!rst_n) exec_spad_wr_en[b] |->
                     (exec_spad_wr_row[b] < SPAD_ROWS))
    else $error("spad: compute write row %0d out of range", exec_spad_wr_row[b]);

    assert property (@(posedge clk) disable iff (!rst_n) mover_spad_rd_req[b] |->
                     (mover_spad_rd_row[b] < SPAD_ROWS))
    else $error("spad: mover read row %0d out of range", mover_spad_rd_row[b]);

    assert property (@(posedge clk) disable iff (!rst_n) mover_spad_wr_req[b] |->
                     (mover_spad_wr_row[b] < SPAD_ROWS))
    else $error("spad: mover write row %0d out of range", mover_spad_wr_row[b]);

    // A read and a write of one row in one cycle would return the old
    // contents, and the scoreboard keeps every program clear of it
    assert property (@(posedge clk) disable iff (!rst_n) !(read_enable[b] && write_enable[b] &&
                                                           (read_row[b] == write_row[b])))
    else $error("spad: bank %0d row %0d read and written in one cycle", b, read_row[b]);

    cover property (@(posedge clk) disable iff (!rst_n) mover_spad_rd_req[b] && exec_spad_rd_en[b]);
    cover property (@(posedge clk) disable iff (!rst_n) mover_spad_wr_req[b] && exec_spad_wr_en[b]);
  end

endmodule

bind apy_spad apy_spad_sva u_spad_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .exec_spad_rd_en    (exec_spad_rd_en),
    .exec_spad_rd_row   (exec_spad_rd_row),
    .exec_spad_wr_en    (exec_spad_wr_en),
    .exec_spad_wr_row   (exec_spad_wr_row),
    .mover_spad_rd_req  (mover_spad_rd_req),
    .mover_spad_rd_row  (mover_spad_rd_row),
    .spad_mover_rd_grant(spad_mover_rd_grant),
    .mover_spad_wr_req  (mover_spad_wr_req),
    .mover_spad_wr_row  (mover_spad_wr_row),
    .spad_mover_wr_grant(spad_mover_wr_grant),
    .read_enable        (read_enable),
    .read_row           (read_row),
    .write_enable       (write_enable),
    .write_row          (write_row)
);
