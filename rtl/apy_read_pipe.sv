// Fixed-latency return of scratchpad reads, with a tag that travels beside the bank grants
module apy_read_pipe #(
    parameter int unsigned BANKS   = 8,
    parameter int unsigned LATENCY = 2,
    parameter int unsigned INFO_W  = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ BANKS-1:0] read_valid,
    input  logic [INFO_W-1:0] read_info,
    output logic [ BANKS-1:0] return_valid,
    output logic [INFO_W-1:0] return_info
);

  logic [ BANKS-1:0] valid_q[LATENCY];
  logic [INFO_W-1:0] info_q [LATENCY];

  if (LATENCY < 1) begin : g_latency_check
    $error("apy_read_pipe needs a latency of at least one cycle");
  end

  // Grants, reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < LATENCY; s++) valid_q[s] <= '0;
    end else begin
      valid_q[0] <= read_valid;
      for (int unsigned s = 1; s < LATENCY; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  // The tag loads every cycle, because it is only read beside a valid grant
  always_ff @(posedge clk) begin
    info_q[0] <= read_info;
    for (int unsigned s = 1; s < LATENCY; s++) info_q[s] <= info_q[s-1];
  end

  assign return_valid = valid_q[LATENCY-1];
  assign return_info  = info_q[LATENCY-1];

endmodule
