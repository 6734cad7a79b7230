// Wait counters of the mover arbiter
module apy_mover_arb_sva
  import apy_pkg::*;
#(
    parameter int unsigned WAIT_W = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [SPAD_BANKS-1:0]                 wr_waiting,
    input logic [SPAD_BANKS-1:0]                 rd_waiting,
    input logic [SPAD_BANKS-1:0][    WAIT_W-1:0] wr_wait_q,
    input logic [SPAD_BANKS-1:0][    WAIT_W-1:0] rd_wait_q
);

  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank
    wr_wait_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_waiting[b] |=> wr_wait_q[b] == WAIT_W'($past(wr_wait_q[b]) + 1'b1))
    else $error("mover write wait counter of bank %0d did not count up", b);

    wr_wait_clears :
    assert property (@(posedge clk) disable iff (!rst_n) !wr_waiting[b] |=> wr_wait_q[b] == '0)
    else $error("mover write wait counter of bank %0d did not clear", b);

    rd_wait_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_waiting[b] |=> rd_wait_q[b] == WAIT_W'($past(rd_wait_q[b]) + 1'b1))
    else $error("mover read wait counter of bank %0d did not count up", b);

    rd_wait_clears :
    assert property (@(posedge clk) disable iff (!rst_n) !rd_waiting[b] |=> rd_wait_q[b] == '0)
    else $error("mover read wait counter of bank %0d did not clear", b);
  end

endmodule

bind apy_mover_arb apy_mover_arb_sva #(
    .WAIT_W(WAIT_W)
) u_mover_arb_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_waiting(wr_waiting),
    .rd_waiting(rd_waiting),
    .wr_wait_q (wr_wait_q),
    .rd_wait_q (rd_wait_q)
);
