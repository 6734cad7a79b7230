// Test-plan cover points of a network plane, bound into apy_noc_plane
module apy_cover_noc #(
    parameter int unsigned INPUTS  = 9,
    parameter int unsigned OUTPUTS = 24
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [OUTPUTS-1:0][INPUTS-1:0] output_request,
    input logic [OUTPUTS-1:0]             output_lock_q,
    input logic [OUTPUTS-1:0]             output_start_two,
    input logic [OUTPUTS-1:0]             output_fire
);

  logic [OUTPUTS-1:0] output_waiting;
  logic [OUTPUTS-1:0] output_contended;

  for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
    assign output_waiting[o]   = output_request[o] != '0;
    assign output_contended[o] = $countones(output_request[o]) > 1;
  end

  // The locked input holds no request, so any request here is another packet waiting
  cover_two_flit_blocks_other :
  cover property (@(posedge clk) disable iff (!rst_n) |(output_lock_q & output_waiting));
  cover_two_flit_wins_contest :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(output_fire & output_start_two & output_contended));

endmodule

bind apy_noc_plane apy_cover_noc #(
    .INPUTS (INPUTS),
    .OUTPUTS(OUTPUTS)
) u_cover_noc (
    .clk             (clk),
    .rst_n           (rst_n),
    .output_request  (output_request),
    .output_lock_q   (output_lock_q),
    .output_start_two(output_start_two),
    .output_fire     (output_fire)
);
