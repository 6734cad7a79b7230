// Arithmetic of the multiplier proof at a width of 12 bits
package apy_mont_mul_fv_pkg;

  localparam int unsigned WIDTH = 12;
  localparam int unsigned HALF_W = WIDTH / 2;
  localparam int unsigned MID_W = WIDTH + 2;
  localparam int unsigned CARRY_W = MID_W - HALF_W;

  // Full product from half-width partial products, exactly x * y
  function automatic logic [2*WIDTH-1:0] split_product(input logic [WIDTH-1:0] x,
                                                       input logic [WIDTH-1:0] y);
    return (2 * WIDTH)'(x[HALF_W-1:0] * y[HALF_W-1:0]) +
        ((2 * WIDTH)'(x[HALF_W-1:0] * y[WIDTH-1:HALF_W]) << HALF_W) +
        ((2 * WIDTH)'(x[WIDTH-1:HALF_W] * y[HALF_W-1:0]) << HALF_W) +
        ((2 * WIDTH)'(x[WIDTH-1:HALF_W] * y[WIDTH-1:HALF_W]) << WIDTH);
  endfunction

  // The multiplier's algorithm stage by stage: what each pipeline stage holds, formed from what
  // the stage before it holds, with the same partial products and sums
  typedef struct packed {
    logic [WIDTH-1:0] ab_low;
    logic [WIDTH-1:0] ab_cross0;
    logic [WIDTH-1:0] ab_cross1;
    logic [WIDTH-1:0] ab_high;
    logic [WIDTH-1:0] q;
    logic [WIDTH-1:0] qinv;
  } stage1_t;

  typedef struct packed {
    logic [WIDTH-1:0]   t_low;
    logic [CARRY_W-1:0] t_carry;
    logic [WIDTH-1:0]   ab_high;
    logic [WIDTH-1:0]   q;
    logic [WIDTH-1:0]   qinv;
  } stage2_t;

  typedef struct packed {
    logic [WIDTH-1:0]  m_low;
    logic [HALF_W-1:0] m_cross0;
    logic [HALF_W-1:0] m_cross1;
    logic [WIDTH-1:0]  t_high;
    logic              t_nonzero;
    logic [WIDTH-1:0]  q;
  } stage3_t;

  typedef struct packed {
    logic [WIDTH-1:0] m;
    logic [WIDTH-1:0] t_high;
    logic             t_nonzero;
    logic [WIDTH-1:0] q;
  } stage4_t;

  typedef struct packed {
    logic [WIDTH-1:0] mq_low;
    logic [WIDTH-1:0] mq_cross0;
    logic [WIDTH-1:0] mq_cross1;
    logic [WIDTH-1:0] mq_high;
    logic [WIDTH-1:0] t_high;
    logic             t_nonzero;
    logic [WIDTH-1:0] q;
  } stage5_t;

  typedef struct packed {
    logic [CARRY_W-1:0] mq_carry;
    logic [WIDTH-1:0]   sum_high;
    logic [WIDTH-1:0]   q;
  } stage6_t;

  function automatic stage1_t stage1(input logic [WIDTH-1:0] a, input logic [WIDTH-1:0] b,
                                     input logic [WIDTH-1:0] q, input logic [WIDTH-1:0] qinv);
    stage1_t s;
    s.ab_low = a[HALF_W-1:0] * b[HALF_W-1:0];
    s.ab_cross0 = a[HALF_W-1:0] * b[WIDTH-1:HALF_W];
    s.ab_cross1 = a[WIDTH-1:HALF_W] * b[HALF_W-1:0];
    s.ab_high = a[WIDTH-1:HALF_W] * b[WIDTH-1:HALF_W];
    s.q = q;
    s.qinv = qinv;
    return s;
  endfunction

  function automatic stage2_t stage2(input stage1_t p);
    logic [MID_W-1:0] ab_mid;
    stage2_t s;
    ab_mid = MID_W'(p.ab_low[WIDTH-1:HALF_W]) + MID_W'(p.ab_cross0) + MID_W'(p.ab_cross1);
    s.t_low = {ab_mid[HALF_W-1:0], p.ab_low[HALF_W-1:0]};
    s.t_carry = ab_mid[MID_W-1:HALF_W];
    s.ab_high = p.ab_high;
    s.q = p.q;
    s.qinv = p.qinv;
    return s;
  endfunction

  function automatic stage3_t stage3(input stage2_t p);
    stage3_t s;
    s.m_low = p.t_low[HALF_W-1:0] * p.qinv[HALF_W-1:0];
    s.m_cross0 = p.t_low[HALF_W-1:0] * p.qinv[WIDTH-1:HALF_W];
    s.m_cross1 = p.t_low[WIDTH-1:HALF_W] * p.qinv[HALF_W-1:0];
    s.t_high = p.ab_high + WIDTH'(p.t_carry);
    s.t_nonzero = (p.t_low != '0);
    s.q = p.q;
    return s;
  endfunction

  function automatic stage4_t stage4(input stage3_t p);
    stage4_t s;
    s.m = {HALF_W'(p.m_low[WIDTH-1:HALF_W] + p.m_cross0 + p.m_cross1), p.m_low[HALF_W-1:0]};
    s.t_high = p.t_high;
    s.t_nonzero = p.t_nonzero;
    s.q = p.q;
    return s;
  endfunction

  function automatic stage5_t stage5(input stage4_t p);
    stage5_t s;
    s.mq_low = p.m[HALF_W-1:0] * p.q[HALF_W-1:0];
    s.mq_cross0 = p.m[HALF_W-1:0] * p.q[WIDTH-1:HALF_W];
    s.mq_cross1 = p.m[WIDTH-1:HALF_W] * p.q[HALF_W-1:0];
    s.mq_high = p.m[WIDTH-1:HALF_W] * p.q[WIDTH-1:HALF_W];
    s.t_high = p.t_high;
    s.t_nonzero = p.t_nonzero;
    s.q = p.q;
    return s;
  endfunction

  function automatic stage6_t stage6(input stage5_t p);
    logic [MID_W-1:0] mq_mid;
    stage6_t s;
    mq_mid = MID_W'(p.mq_low[WIDTH-1:HALF_W]) + MID_W'(p.mq_cross0) + MID_W'(p.mq_cross1);
    s.mq_carry = mq_mid[MID_W-1:HALF_W];
    s.sum_high = p.t_high + p.mq_high + WIDTH'(p.t_nonzero);
    s.q = p.q;
    return s;
  endfunction

  // Final sum and the subtraction by mask
  function automatic logic [WIDTH-1:0] stage7(input stage6_t p);
    logic [WIDTH-1:0] t_sum;
    logic [  WIDTH:0] t_minus_q;
    t_sum = p.sum_high + WIDTH'(p.mq_carry);
    t_minus_q = (WIDTH + 1)'(p.sum_high) + (WIDTH + 1)'(p.mq_carry) - (WIDTH + 1)'(p.q);
    return t_minus_q[WIDTH] ? t_sum : t_minus_q[WIDTH-1:0];
  endfunction

  // The whole algorithm in one cycle, as the stages compose it. The lemma tasks show that this is
  // the Montgomery product.
  typedef struct packed {
    logic [WIDTH-1:0] t_low;
    logic [WIDTH-1:0] t_high;
    logic [WIDTH-1:0] m;
    logic [WIDTH-1:0] product;
  } montgomery_t;

  function automatic montgomery_t montgomery(input logic [WIDTH-1:0] a, input logic [WIDTH-1:0] b,
                                             input logic [WIDTH-1:0] q,
                                             input logic [WIDTH-1:0] qinv);
    stage2_t s2;
    stage3_t s3;
    stage4_t s4;
    montgomery_t r;
    s2 = stage2(stage1(a, b, q, qinv));
    s3 = stage3(s2);
    s4 = stage4(s3);
    r.t_low = s2.t_low;
    r.t_high = s3.t_high;
    r.m = s4.m;
    r.product = stage7(stage6(stage5(s4)));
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
