// Partial product of two half-width operands as an AND array reduced to two
// rows by 4:2 steps. The rows are left unadded, so a multiply stage holds no
// carry chain. Every intermediate row is at most the product, so no carry
// leaves the word and the two rows add up exactly.
module apy_mul_half #(
    parameter int unsigned HALF_W = 16
) (
    input  logic [  HALF_W-1:0] x,
    input  logic [  HALF_W-1:0] y,
    output logic [2*HALF_W-1:0] sum_row,
    output logic [2*HALF_W-1:0] carry_row
);

  localparam int unsigned WIDTH = 2 * HALF_W;
  localparam int unsigned SUM_W = WIDTH + 3;
  localparam int unsigned TREE_ROWS = 2 ** $clog2(HALF_W);

  typedef logic [SUM_W-1:0] word_t;

  typedef struct packed {
    word_t sum_row;
    word_t carry_row;
  } word_pair_t;

  function automatic word_pair_t compress(input word_t row0, input word_t row1, input word_t row2);
    word_pair_t pair;
    pair.sum_row   = row0 ^ row1 ^ row2;
    pair.carry_row = ((row0 & row1) | (row0 & row2) | (row1 & row2)) << 1;
    return pair;
  endfunction

  typedef struct packed {
    logic [WIDTH-1:0] sum_row;
    logic [WIDTH-1:0] carry_row;
  } rows_t;

  function automatic rows_t multiply_half(input logic [HALF_W-1:0] lhs,
                                          input logic [HALF_W-1:0] rhs);
    word_t rows[TREE_ROWS];
    logic [TREE_ROWS-1:0] rhs_wide;
    logic [HALF_W-1:0] row_bits;
    word_pair_t first;
    word_pair_t second;
    rows_t rows_out;
    rhs_wide = TREE_ROWS'(rhs);
    for (int unsigned row = 0; row < TREE_ROWS; row++) begin
      row_bits  = lhs & {HALF_W{rhs_wide[row]}};
      rows[row] = word_t'(row_bits) << row;
    end

    // 4:2 steps, halving the rows each level
    for (int unsigned count = TREE_ROWS; count > 2; count = count / 2) begin
      for (int unsigned group = 0; group < count / 4; group++) begin
        first = compress(rows[4*group], rows[4*group+1], rows[4*group+2]);
        second = compress(first.sum_row, first.carry_row, rows[4*group+3]);
        rows[2*group] = second.sum_row;
        rows[2*group+1] = second.carry_row;
      end
    end
    rows_out.sum_row   = rows[0][WIDTH-1:0];
    rows_out.carry_row = rows[1][WIDTH-1:0];
    return rows_out;
  endfunction

  rows_t product_rows;

  assign product_rows = multiply_half(x, y);
  assign sum_row = product_rows.sum_row;
  assign carry_row = product_rows.carry_row;

endmodule
