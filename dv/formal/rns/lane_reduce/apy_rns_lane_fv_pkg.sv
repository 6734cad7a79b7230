// Arithmetic of the RNS lane proofs at a width of 12 bits
package apy_rns_lane_fv_pkg;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned HALF_W = WIDTH / 2;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned LATENCY = 13;
  localparam int unsigned ACC_W = 2 * WIDTH + 4;
  localparam int unsigned HIGH_W = ACC_W - WIDTH;
  localparam int unsigned T_W = WIDTH + 5;
  localparam int unsigned MID_W = WIDTH + 2;
  localparam int unsigned CARRY_W = HALF_W + 2;
  localparam int unsigned STEPS = 6;
  localparam int unsigned WIDE_W = ACC_W + 4;
  localparam int unsigned TERMS = 32;

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [T_W-1:0] t_word_t;

  // Stage 2 sums ten rows: the product's eight, then the accumulator's sum and carry rows
  localparam int unsigned TREE_ROWS = 10;
  localparam int unsigned COMPRESSORS = TREE_ROWS - 2;

  typedef struct packed {
    acc_t sum_row;
    acc_t carry_row;
  } acc_pair_t;

  typedef acc_t [TREE_ROWS-1:0] tree_rows_t;

  function automatic acc_pair_t compress(input acc_t x, input acc_t y, input acc_t z);
    acc_pair_t pair;
    pair.sum_row   = x ^ y ^ z;
    pair.carry_row = ((x & y) | (x & z) | (y & z)) << 1;
    return pair;
  endfunction

  // The lane's tree as a list of rows in which each compressor in turn replaces three
  // neighbours, at position first, by its sum and carry rows. The compressors of level 1 sit at
  // rows 0, 2 and 4, those of level 2 at rows 0 and 2, and the last three at row 0.
  function automatic int unsigned compressor_row(input int unsigned compressor);
    case (compressor)
      1, 4: return 2;
      2: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic tree_rows_t compress_at(input tree_rows_t rows, input int unsigned first);
    tree_rows_t next;
    acc_pair_t  pair;
    pair = compress(rows[first], rows[first+1], rows[first+2]);
    next = '0;
    for (int row = 0; row < TREE_ROWS - 1; row++) begin
      if (row < first) next[row] = rows[row];
      else if (row == first) next[row] = pair.sum_row;
      else if (row == first + 1) next[row] = pair.carry_row;
      else next[row] = rows[row+1];
    end
    return next;
  endfunction

  // Sum of the first count rows, added one at a time from row 0
  function automatic acc_t row_total(input tree_rows_t rows, input int unsigned count);
    acc_t total;
    total = rows[0];
    for (int row = 1; row < TREE_ROWS; row++) begin
      if (row < count) total = total + rows[row];
    end
    return total;
  endfunction

  // Product of two words as the sum of its half-word partial products, which is the product
  // by distributivity. The proofs state every product this way, because the solvers did not
  // decide the equivalence of a whole-word product with the lane's partial products in time.
  function automatic wide_t split_product(input logic [WIDTH-1:0] x, input logic [WIDTH-1:0] y);
    return wide_t'(x[HALF_W-1:0] * y[HALF_W-1:0]) +
        (wide_t'(x[HALF_W-1:0] * y[WIDTH-1:HALF_W]) << HALF_W) +
        (wide_t'(x[WIDTH-1:HALF_W] * y[HALF_W-1:0]) << HALF_W) +
        (wide_t'(x[WIDTH-1:HALF_W] * y[WIDTH-1:HALF_W]) << WIDTH);
  endfunction

  // The specification's result for an accumulated V: Montgomery step, masked subtractions of
  // 32p down to p, low word. j counts the multiples of p taken off t.
  typedef struct packed {
    logic [WIDTH-1:0] m;
    wide_t            t;
    logic [5:0]       j;
    logic [WIDTH-1:0] result;
  } reduction_t;

  function automatic reduction_t reduce(input acc_t v, input logic [WIDTH-1:0] p,
                                        input logic [WIDTH-1:0] pinv);
    reduction_t r;
    wide_t rest;
    r.m  = WIDTH'(split_product(v[WIDTH-1:0], pinv));
    r.t  = (wide_t'(v) + split_product(r.m, p)) >> WIDTH;
    r.j  = '0;
    rest = r.t;
    for (int shift = 5; shift >= 0; shift--) begin
      if (rest >= (wide_t'(p) << shift)) begin
        rest = rest - (wide_t'(p) << shift);
        r.j[shift] = 1'b1;
      end
    end
    r.result = rest[WIDTH-1:0];
    return r;
  endfunction

  // The lane's algorithm without its pipeline: the same partial products and sums, each value
  // as one stage holds it
  typedef struct packed {
    logic [WIDTH-1:0]          p;
    logic [WIDTH-1:0]          pinv;
    logic [WIDTH-1:0]          v_low;
    logic [HIGH_W-1:0]         v_high;
    logic                      v_nonzero;
    logic [WIDTH-1:0]          m_low;
    logic [HALF_W-1:0]         m_cross0;
    logic [HALF_W-1:0]         m_cross1;
    logic [WIDTH-1:0]          m;
    logic [WIDTH-1:0]          mq_low;
    logic [WIDTH-1:0]          mq_cross0;
    logic [WIDTH-1:0]          mq_cross1;
    logic [WIDTH-1:0]          mq_high;
    logic [CARRY_W-1:0]        mq_carry;
    t_word_t                   sum_high;
    logic [STEPS-1:0][T_W-1:0] t_step;
    logic [WIDTH-1:0]          result;
  } algorithm_t;

  function automatic algorithm_t algorithm(input acc_t v, input logic [WIDTH-1:0] p,
                                           input logic [WIDTH-1:0] pinv);
    algorithm_t r;
    logic [MID_W-1:0] mq_mid;
    logic [WIDTH-1:0] m_cross0_full;
    logic [WIDTH-1:0] m_cross1_full;
    t_word_t t;
    r.p = p;
    r.pinv = pinv;
    r.v_low = v[WIDTH-1:0];
    r.v_high = v[ACC_W-1:WIDTH];
    r.v_nonzero = (r.v_low != '0);
    r.m_low = r.v_low[HALF_W-1:0] * pinv[HALF_W-1:0];
    m_cross0_full = r.v_low[HALF_W-1:0] * pinv[WIDTH-1:HALF_W];
    m_cross1_full = r.v_low[WIDTH-1:HALF_W] * pinv[HALF_W-1:0];
    r.m_cross0 = m_cross0_full[HALF_W-1:0];
    r.m_cross1 = m_cross1_full[HALF_W-1:0];
    r.m = {HALF_W'(r.m_low[WIDTH-1:HALF_W] + r.m_cross0 + r.m_cross1), r.m_low[HALF_W-1:0]};
    r.mq_low = r.m[HALF_W-1:0] * p[HALF_W-1:0];
    r.mq_cross0 = r.m[HALF_W-1:0] * p[WIDTH-1:HALF_W];
    r.mq_cross1 = r.m[WIDTH-1:HALF_W] * p[HALF_W-1:0];
    r.mq_high = r.m[WIDTH-1:HALF_W] * p[WIDTH-1:HALF_W];
    mq_mid = MID_W'(r.mq_low[WIDTH-1:HALF_W]) + MID_W'(r.mq_cross0) + MID_W'(r.mq_cross1);
    r.mq_carry = mq_mid[MID_W-1:HALF_W];
    r.sum_high = T_W'(r.v_high) + T_W'(r.mq_high) + T_W'(r.v_nonzero);
    t = r.sum_high + T_W'(r.mq_carry);
    for (int step = 0; step < STEPS; step++) begin
      if (t >= (t_word_t'(p) << (STEPS - 1 - step))) t = t - (t_word_t'(p) << (STEPS - 1 - step));
      r.t_step[step] = t;
    end
    r.result = t[WIDTH-1:0];
    return r;
  endfunction

  // Odd modulus from 3 to 2^(WIDTH-1) - 1 with p * p' = -1 mod 2^WIDTH
  function automatic logic modulus_ok(input logic [WIDTH-1:0] p, input logic [WIDTH-1:0] pinv);
    logic [WIDTH-1:0] product;
    product = p * pinv;
    return p[0] && (p >= WIDTH'(3)) && !p[WIDTH-1] && (product == '1);
  endfunction

  // Largest V of 32 products of a word and a constant below p
  function automatic acc_t sum_bound(input logic [WIDTH-1:0] p);
    return acc_t'(TERMS) * acc_t'({WIDTH{1'b1}}) * (acc_t'(p) - acc_t'(1));
  endfunction

endpackage
