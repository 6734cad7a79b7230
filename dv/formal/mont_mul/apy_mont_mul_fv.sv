// Proof harness of the Montgomery multiplier at 12 bits: the pipeline computes the algorithm of
// the multiplier for every input, at a fixed latency
module apy_mont_mul_fv (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] a,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] b,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] q,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] qinv
);

  import apy_mont_mul_fv_pkg::*;

  localparam int unsigned LATENCY = 7;

  logic             out_valid;
  logic [WIDTH-1:0] product;

  apy_mont_mul #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .q        (q),
      .qinv     (qinv),
      .out_valid(out_valid),
      .product  (product)
  );

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  // Reference pipeline: each stage holds what the algorithm forms from the reference stage before
  // it, loaded when the multiplier's stage loads
  logic [LATENCY:1] valid_q;
  stage1_t expected_s1;
  stage2_t expected_s2;
  stage3_t expected_s3;
  stage4_t expected_s4;
  stage5_t expected_s5;
  stage6_t expected_s6;
  logic [WIDTH-1:0] expected_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) expected_s1 <= stage1(a, b, q, qinv);
    if (valid_q[1]) expected_s2 <= stage2(expected_s1);
    if (valid_q[2]) expected_s3 <= stage3(expected_s2);
    if (valid_q[3]) expected_s4 <= stage4(expected_s3);
    if (valid_q[4]) expected_s5 <= stage5(expected_s4);
    if (valid_q[5]) expected_s6 <= stage6(expected_s5);
    if (valid_q[6]) expected_product <= stage7(expected_s6);
  end

  // A partial product is held as two rows, whose sum must be exact: a carry out of the top would
  // show as a wrong high bit here
  function automatic logic [WIDTH:0] rows_sum(input logic [WIDTH-1:0] sum,
                                              input logic [WIDTH-1:0] carry);
    return (WIDTH + 1)'(sum) + (WIDTH + 1)'(carry);
  endfunction

  // Every stage register against the reference. Because the reference of a stage is formed from
  // the reference stage before it, which the stage before matches, each assertion needs one
  // stage of logic only, and together they hold by induction from reset.
  always_comb begin
    if (rst_n && !first_cycle_q) begin
      assert (dut.valid_q == valid_q);
      if (valid_q[1]) begin
        assert (rows_sum(dut.ab_low_s1.sum_row, dut.ab_low_s1.carry_row) == expected_s1.ab_low);
        assert (rows_sum(
            dut.ab_cross0_s1.sum_row, dut.ab_cross0_s1.carry_row
        ) == expected_s1.ab_cross0);
        assert (rows_sum(
            dut.ab_cross1_s1.sum_row, dut.ab_cross1_s1.carry_row
        ) == expected_s1.ab_cross1);
        assert (rows_sum(dut.ab_high_s1.sum_row, dut.ab_high_s1.carry_row) == expected_s1.ab_high);
        assert ((dut.q_s1 == expected_s1.q) && (dut.qinv_s1 == expected_s1.qinv));
      end
      if (valid_q[2]) begin
        assert (dut.t_low_s2 == expected_s2.t_low);
        assert (dut.t_low_copy_s2 == expected_s2.t_low[HALF_W-1:0]);
        assert (dut.qinv_copy_s2 == expected_s2.qinv[HALF_W-1:0]);
        assert (dut.t_carry_s2 == expected_s2.t_carry);
        assert (dut.ab_high_s2 == expected_s2.ab_high);
        assert ((dut.q_s2 == expected_s2.q) && (dut.qinv_s2 == expected_s2.qinv));
      end
      if (valid_q[3]) begin
        assert (rows_sum(dut.m_low_s3.sum_row, dut.m_low_s3.carry_row) == expected_s3.m_low);
        assert (HALF_W'(dut.m_cross0_s3.sum_row + dut.m_cross0_s3.carry_row) ==
                expected_s3.m_cross0);
        assert (HALF_W'(dut.m_cross1_s3.sum_row + dut.m_cross1_s3.carry_row) ==
                expected_s3.m_cross1);
        assert (dut.t_high_s3 == expected_s3.t_high);
        assert (dut.t_nonzero_s3 == expected_s3.t_nonzero);
        assert (dut.q_s3 == expected_s3.q);
      end
      if (valid_q[4]) begin
        assert (dut.m_s4 == expected_s4.m);
        assert (dut.m_copy_s4 == expected_s4.m);
        assert (dut.q_copy_s4 == expected_s4.q);
        assert (dut.t_high_s4 == expected_s4.t_high);
        assert (dut.t_nonzero_s4 == expected_s4.t_nonzero);
        assert (dut.q_s4 == expected_s4.q);
      end
      if (valid_q[5]) begin
        assert (rows_sum(dut.mq_low_s5.sum_row, dut.mq_low_s5.carry_row) == expected_s5.mq_low);
        assert (rows_sum(
            dut.mq_cross0_s5.sum_row, dut.mq_cross0_s5.carry_row
        ) == expected_s5.mq_cross0);
        assert (rows_sum(
            dut.mq_cross1_s5.sum_row, dut.mq_cross1_s5.carry_row
        ) == expected_s5.mq_cross1);
        assert (rows_sum(dut.mq_high_s5.sum_row, dut.mq_high_s5.carry_row) == expected_s5.mq_high);
        assert (dut.t_high_s5 == expected_s5.t_high);
        assert (dut.t_nonzero_s5 == expected_s5.t_nonzero);
        assert (dut.q_s5 == expected_s5.q);
      end
      if (valid_q[6]) begin
        assert (dut.mq_carry_s6 == expected_s6.mq_carry);
        assert (dut.sum_high_s6 == expected_s6.sum_high);
        assert (dut.q_s6 == expected_s6.q);
      end
      assert (out_valid == valid_q[LATENCY]);
      if (out_valid) assert (product == expected_product);
    end
    cover (rst_n && out_valid);
  end

endmodule

// Lemma: for operands within the contract the algorithm gives a * b * 2^-WIDTH mod q. Its own
// m is the witness: t = a * b + m * q is a multiple of 2^WIDTH, and the product is
// t / 2^WIDTH or that less q, and below q.
module apy_mont_mul_result_fv (
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] a,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] b,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] q,
    input logic [apy_mont_mul_fv_pkg::WIDTH-1:0] qinv
);

  import apy_mont_mul_fv_pkg::*;

  montgomery_t             result;
  logic        [2*WIDTH:0] t;
  logic        [  WIDTH:0] t_high;

  assign result = montgomery(a, b, q, qinv);
  assign t = (2 * WIDTH + 1)'(split_product(a, b)) + (2 * WIDTH + 1)'(split_product(result.m, q));
  assign t_high = t[2*WIDTH:WIDTH];

  always_comb begin
    assume (modulus_ok(q, qinv) && operands_ok(a, b, q));
`ifdef APY_FV_ASSUME_CANCEL
    assume (WIDTH'(t) == '0);
`endif
`ifdef APY_FV_CHECK_CANCEL
    assert (WIDTH'(t) == '0);
`endif
`ifdef APY_FV_CHECK_RESULT
    assert ({result.t_high, result.t_low} == split_product(a, b));
    assert (result.product < q);
    assert ((t_high == (WIDTH + 1)'(result.product)) ||
            (t_high == (WIDTH + 1)'(result.product) + (WIDTH + 1)'(q)));
`endif
  end

endmodule
