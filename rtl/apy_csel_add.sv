// Carry-select adder in blocks of BLOCK_W bits. Synthesis rebuilds a whole
// `+` to its own timing guess, which leaves nothing for the wires of the full
// chip, so the block sums are kept and only the selects chain.
module apy_csel_add #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned BLOCK_W = 8
) (
    input  logic [WIDTH-1:0] x,
    input  logic [WIDTH-1:0] y,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned BLOCKS = (WIDTH + BLOCK_W - 1) / BLOCK_W;
  localparam int unsigned PAD_W = BLOCKS * BLOCK_W;

  logic [PAD_W-1:0] x_pad;
  logic [PAD_W-1:0] y_pad;
  // The padding bits and the last block's carry go nowhere
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] sum_pad;
  logic [BLOCKS:0] block_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  (* keep *) logic [BLOCKS-1:0][BLOCK_W:0] plain;
  (* keep *) logic [BLOCKS-1:0][BLOCK_W:0] carried;

  assign x_pad = PAD_W'(x);
  assign y_pad = PAD_W'(y);
  assign block_carry[0] = carry_in;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    assign plain[block] = (BLOCK_W + 1)'(x_pad[block*BLOCK_W+:BLOCK_W]) +
        (BLOCK_W + 1)'(y_pad[block*BLOCK_W+:BLOCK_W]);
    assign carried[block] = (BLOCK_W + 1)'(x_pad[block*BLOCK_W+:BLOCK_W]) +
        (BLOCK_W + 1)'(y_pad[block*BLOCK_W+:BLOCK_W]) + (BLOCK_W + 1)'(1);
    assign sum_pad[block*BLOCK_W+:BLOCK_W] = block_carry[block] ?
        carried[block][BLOCK_W-1:0] : plain[block][BLOCK_W-1:0];
    assign block_carry[block+1] = block_carry[block] ?
        carried[block][BLOCK_W] : plain[block][BLOCK_W];
  end

  assign sum = WIDTH'(sum_pad);

endmodule
