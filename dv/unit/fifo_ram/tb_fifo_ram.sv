// RAM FIFO unit test against the flop FIFO at the mover's size and two others
module tb_fifo_ram;

  import apy_pkg::*;

  localparam int unsigned CYCLES = 120000;
  localparam int unsigned SIZES = 3;

  logic clk;
  logic [SIZES-1:0] finished;
  int unsigned errors[SIZES];
  int unsigned checks[SIZES];

  // Landing buffer of the mover
  tb_fifo_ram_pair #(
      .WIDTH ($bits(flit_t)),
      .DEPTH (CORE_TGT_RX_DEPTH),
      .CYCLES(CYCLES)
  ) u_landing (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0]),
      .checks  (checks[0])
  );

  // Small depth, where the RAM holds at most one entry
  tb_fifo_ram_pair #(
      .WIDTH (12),
      .DEPTH (3),
      .CYCLES(CYCLES)
  ) u_small (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1]),
      .checks  (checks[1])
  );

  // Two macro rows and two macro columns
  tb_fifo_ram_pair #(
      .WIDTH (70),
      .DEPTH (130),
      .CYCLES(CYCLES)
  ) u_large (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2]),
      .checks  (checks[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;

    wait (&finished);
    total_errors = 0;
    total_checks = 0;
    for (int unsigned size = 0; size < SIZES; size++) begin
      total_errors += errors[size];
      total_checks += checks[size];
    end
    if (total_errors != 0) $fatal(1, "tb_fifo_ram FAIL with %0d errors", total_errors);
    if (total_checks < SIZES * CYCLES) $fatal(1, "tb_fifo_ram FAIL: %0d checks", total_checks);
    $display("tb_fifo_ram PASS: %0d cycles at each of %0d sizes, %0d output checks", CYCLES, SIZES,
             total_checks);
    $finish;
  end

  initial begin
    repeat (2 * CYCLES) @(posedge clk);
    $fatal(1, "tb_fifo_ram FAIL: timeout");
  end

endmodule
