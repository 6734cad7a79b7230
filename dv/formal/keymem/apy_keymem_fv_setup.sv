// Reset, symbolic choices and release sweeps of the key isolation proofs
module apy_keymem_fv_setup #(
    parameter int unsigned WIDTH = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [         WIDTH-1:0] choice,
    input  logic [apy_pkg::CTX_W-1:0] watched_ctx,
    input  logic                      release_start,
    input  logic [apy_pkg::CTX_W-1:0] release_ctx,
    input  logic                      release_busy,
    input  logic                      reset_busy,
    output logic                      bank_release_start,
    output logic [apy_pkg::CTX_W-1:0] bank_release_ctx
);

  logic             first_cycle_q = 1'b1;
  logic [WIDTH-1:0] choice_q;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
    choice_q      <= choice;
  end

  // Reset in the first cycle and at any time after. The choices hold still, and context 0
  // owns nothing, so it is never watched.
  always_comb begin
    if (first_cycle_q) assume (!rst_n);
    if (!first_cycle_q) assume (choice == choice_q);
    assume (watched_ctx != '0);
  end

  // Release sweeps start as the key memory starts them, and the context holds until the next
  assign bank_release_start = release_start && !release_busy && !reset_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_release_ctx <= '0;
    end else if (bank_release_start) begin
      bank_release_ctx <= release_ctx;
    end
  end

endmodule
