// Checker of the reset synchronizer, bound into apy_rst_sync
module apy_rst_sync_sva #(
    parameter int unsigned COPIES = 1
) (
    input logic              clk,
    input logic              rst_n_async,
    input logic              arm_q,
    input logic [COPIES-1:0] rst_n_sync
);

  // Every copy releases on the same edge
  assert property (@(posedge clk) rst_n_sync == '0 || rst_n_sync == '1)
  else $error("reset copies differ: %b", $sampled(rst_n_sync));

  // No copy is released while the input holds reset
  assert property (@(posedge clk) !rst_n_async |-> rst_n_sync == '0)
  else $error("reset copy released while rst_n_async is low");

  // Release on the second edge with the input high
  assert property (@(posedge clk) $rose(rst_n_sync[0]) |-> arm_q && $past(arm_q))
  else $error("reset copies released without the first stage");

endmodule

bind apy_rst_sync apy_rst_sync_sva #(
    .COPIES(COPIES)
) u_rst_sync_sva (
    .clk        (clk),
    .rst_n_async(rst_n_async),
    .arm_q      (arm_q),
    .rst_n_sync (rst_n_sync)
);
