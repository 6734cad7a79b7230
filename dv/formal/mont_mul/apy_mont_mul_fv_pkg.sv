// Arithmetic of the multiplier proof at a width of 12 bits
package apy_mont_mul_fv_pkg;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned HALF_W = WIDTH / 2;

  // Full product from half-width partial products, exactly x * y
  function automatic logic [2*WIDTH-1:0] split_product(input logic [WIDTH-1:0] x,
                                                       input logic [WIDTH-1:0] y);
    return (2 * WIDTH)'(x[HALF_W-1:0] * y[HALF_W-1:0]) +
        ((2 * WIDTH)'(x[HALF_W-1:0] * y[WIDTH-1:HALF_W]) << HALF_W) +
        ((2 * WIDTH)'(x[WIDTH-1:HALF_W] * y[HALF_W-1:0]) << HALF_W) +
        ((2 * WIDTH)'(x[WIDTH-1:HALF_W] * y[WIDTH-1:HALF_W]) << WIDTH);
  endfunction

  // Product mod 2^WIDTH from the same partial products, exactly x * y mod 2^WIDTH
  function automatic logic [WIDTH-1:0] split_low_product(input logic [WIDTH-1:0] x,
                                                         input logic [WIDTH-1:0] y);
    logic [ WIDTH-1:0] low;
    logic [HALF_W-1:0] cross0;
    logic [HALF_W-1:0] cross1;
    low = WIDTH'(x[HALF_W-1:0] * y[HALF_W-1:0]);
    cross0 = HALF_W'(x[HALF_W-1:0] * y[WIDTH-1:HALF_W]);
    cross1 = HALF_W'(x[WIDTH-1:HALF_W] * y[HALF_W-1:0]);
    return {HALF_W'(low[WIDTH-1:HALF_W] + cross0 + cross1), low[HALF_W-1:0]};
  endfunction

  // The multiplier's algorithm without its pipeline: the same partial products and sums, in one
  // cycle. The pipeline task shows that the multiplier computes this, and the lemma tasks that
  // this is the Montgomery product.
  localparam int unsigned MID_W = WIDTH + 2;

  typedef struct packed {
    logic [WIDTH-1:0]        ab_low;
    logic [WIDTH-1:0]        ab_cross0;
    logic [WIDTH-1:0]        ab_cross1;
    logic [WIDTH-1:0]        ab_high;
    logic [WIDTH-1:0]        t_low;
    logic [MID_W-HALF_W-1:0] t_carry;
    logic [WIDTH-1:0]        t_high;
    logic [WIDTH-1:0]        m_low;
    logic [HALF_W-1:0]       m_cross0;
    logic [HALF_W-1:0]       m_cross1;
    logic [WIDTH-1:0]        m;
    logic [WIDTH-1:0]        mq_low;
    logic [WIDTH-1:0]        mq_cross0;
    logic [WIDTH-1:0]        mq_cross1;
    logic [WIDTH-1:0]        mq_high;
    logic [MID_W-HALF_W-1:0] mq_carry;
    logic [WIDTH-1:0]        sum_high;
    logic [WIDTH-1:0]        product;
  } montgomery_t;

  function automatic montgomery_t montgomery(input logic [WIDTH-1:0] a, input logic [WIDTH-1:0] b,
                                             input logic [WIDTH-1:0] q,
                                             input logic [WIDTH-1:0] qinv);
    logic [MID_W-1:0] ab_mid;
    logic [MID_W-1:0] mq_mid;
    logic [WIDTH-1:0] t_sum;
    logic [WIDTH:0] t_minus_q;
    montgomery_t r;

    r.ab_low = a[HALF_W-1:0] * b[HALF_W-1:0];
    r.ab_cross0 = a[HALF_W-1:0] * b[WIDTH-1:HALF_W];
    r.ab_cross1 = a[WIDTH-1:HALF_W] * b[HALF_W-1:0];
    r.ab_high = a[WIDTH-1:HALF_W] * b[WIDTH-1:HALF_W];
    ab_mid = MID_W'(r.ab_low[WIDTH-1:HALF_W]) + MID_W'(r.ab_cross0) + MID_W'(r.ab_cross1);
    r.t_low = {ab_mid[HALF_W-1:0], r.ab_low[HALF_W-1:0]};
    r.t_carry = ab_mid[MID_W-1:HALF_W];
    r.t_high = r.ab_high + WIDTH'(r.t_carry);
    r.m_low = r.t_low[HALF_W-1:0] * qinv[HALF_W-1:0];
    r.m_cross0 = r.t_low[HALF_W-1:0] * qinv[WIDTH-1:HALF_W];
    r.m_cross1 = r.t_low[WIDTH-1:HALF_W] * qinv[HALF_W-1:0];
    r.m = {HALF_W'(r.m_low[WIDTH-1:HALF_W] + r.m_cross0 + r.m_cross1), r.m_low[HALF_W-1:0]};
    r.mq_low = r.m[HALF_W-1:0] * q[HALF_W-1:0];
    r.mq_cross0 = r.m[HALF_W-1:0] * q[WIDTH-1:HALF_W];
    r.mq_cross1 = r.m[WIDTH-1:HALF_W] * q[HALF_W-1:0];
    r.mq_high = r.m[WIDTH-1:HALF_W] * q[WIDTH-1:HALF_W];
    mq_mid = MID_W'(r.mq_low[WIDTH-1:HALF_W]) + MID_W'(r.mq_cross0) + MID_W'(r.mq_cross1);
    r.mq_carry = mq_mid[MID_W-1:HALF_W];
    r.sum_high = r.t_high + r.mq_high + WIDTH'(r.t_low != '0);
    t_sum = r.sum_high + WIDTH'(r.mq_carry);
    t_minus_q = (WIDTH + 1)'(r.sum_high) + (WIDTH + 1)'(r.mq_carry) - (WIDTH + 1)'(q);
    r.product = t_minus_q[WIDTH] ? t_sum : t_minus_q[WIDTH-1:0];
    return r;
  endfunction

  // Operand contract of the multiplier
  function automatic logic modulus_ok(input logic [WIDTH-1:0] q, input logic [WIDTH-1:0] qinv);
    logic [WIDTH-1:0] q_qinv;
    q_qinv = q * qinv;
    return q[0] && (q >= WIDTH'(3)) && !q[WIDTH-1] && (q_qinv == '1);
  endfunction

  function automatic logic operands_ok(input logic [WIDTH-1:0] a, input logic [WIDTH-1:0] b,
                                       input logic [WIDTH-1:0] q);
    return ((a < q) && ((WIDTH + 1)'(b) < {q, 1'b0})) || ((b < q) && ((WIDTH + 1)'(a) < {q, 1'b0}));
  endfunction

endpackage
