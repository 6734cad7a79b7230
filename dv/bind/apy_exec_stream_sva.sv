// Checker of one compute stream and its twiddle FIFO
module apy_exec_stream_sva #(
    parameter int unsigned TWID_FIFO_DEPTH = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               finish,
    input logic               busy,
    input logic               issue,
    input logic               step_ready,
    input logic               data_valid,
    input logic               twid_valid,
    input logic               claim,
    input logic [COUNT_W-1:0] ripe,
    input logic [COUNT_W-1:0] outstanding,
    input logic               twid_rsp_valid,
    input logic               fifo_push_ready,
    input logic               twid_pop,
    input logic               fifo_pop_valid
);

  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("exec stream: command into a busy stream");

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> busy && step_ready)
  else $error("exec stream: issue of a step that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n) claim |-> (ripe != '0))
  else $error("exec stream: twiddle claimed before it can arrive");

  assert property (@(posedge clk) disable iff (!rst_n) twid_rsp_valid |-> fifo_push_ready)
  else $error("exec stream: twiddle FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) twid_pop |-> fifo_pop_valid)
  else $error("exec stream: twiddle taken from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= COUNT_W'(TWID_FIFO_DEPTH))
  else $error("exec stream: more lookups than FIFO entries");

  // A finished command leaves nothing behind in its stream
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> busy && !data_valid &&
                   !twid_valid && (ripe == '0) && (outstanding == '0) && !fifo_pop_valid)
  else $error("exec stream: command finished with steps or twiddles left");

endmodule

bind apy_exec_stream apy_exec_stream_sva #(
    .TWID_FIFO_DEPTH(TWID_FIFO_DEPTH),
    .COUNT_W        (COUNT_W)
) u_exec_stream_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .finish         (finish),
    .busy           (busy_q),
    .issue          (issue),
    .step_ready     (step_ready),
    .data_valid     (data_valid),
    .twid_valid     (twid_valid),
    .claim          (claim),
    .ripe           (ripe_q),
    .outstanding    (outstanding_q),
    .twid_rsp_valid (twid_rsp_valid),
    .fifo_push_ready(fifo_push_ready),
    .twid_pop       (twid_pop),
    .fifo_pop_valid (fifo_pop_valid)
);
