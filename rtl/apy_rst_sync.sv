// Reset synchronizer: asynchronous assertion, release after two clock edges
module apy_rst_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic [1:0] stages_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) stages_q <= '0;
    else stages_q <= {stages_q[0], 1'b1};
  end

  assign rst_n_sync = stages_q[1];

endmodule
