// Reset synchronizer: asynchronous assertion, release after two clock edges
module apy_rst_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // The synchronized reset also gates the register port's readies, so it
  // feeds logic as well as asynchronous resets.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stages_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) stages_q <= '0;
    else stages_q <= {stages_q[0], 1'b1};
  end

  assign rst_n_sync = stages_q[1];

endmodule
