// Reset synchronizer: asserts at once, releases on the second clock edge.
// The first stage is shared and the last stage has one flop for each reset
// destination (a unit or a core), so every copy releases on the same edge
// and each copy's net ends at its own unit's reset port.
module apy_rst_sync #(
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n_async,
    output logic [COPIES-1:0] rst_n_sync
);

  logic arm_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) arm_q <= 1'b0;
    else arm_q <= 1'b1;
  end

  // Release copies
  // Synthesis would join equal flops, so each copy is kept as a flop of its
  // own. A copy's reset also gates readies in its unit, so it feeds logic as
  // well as asynchronous resets.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    /* verilator lint_off SYNCASYNCNET */
    (* dont_touch = "true" *) logic release_q;
    /* verilator lint_on SYNCASYNCNET */

    always_ff @(posedge clk or negedge rst_n_async) begin
      if (!rst_n_async) release_q <= 1'b0;
      else release_q <= arm_q;
    end

    assign rst_n_sync[copy] = release_q;
  end

endmodule
