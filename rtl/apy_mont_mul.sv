// Montgomery product a * b * 2^-32 mod q over seven stages, one product a cycle.
// We split each 32x32 product into 16x16 partial products registered in one
// stage and summed in the next, so no stage holds more than one multiply or
// one carry-propagate add. One operand must be in [0, q) and the other in
// [0, 2q), which keeps t below 2q, and a final subtraction by mask makes it
// canonical. q and qinv travel with their operands, so every cycle may use a
// different modulus.
module apy_mont_mul (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [31:0] a,
    input  logic [31:0] b,
    input  logic [31:0] q,
    input  logic [31:0] qinv,
    output logic        out_valid,
    output logic [31:0] product
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned CARRY_W = 18;
  localparam int unsigned MID_W = 34;

  logic [STAGES:1] valid_q;

  // Stage 1: partial products of a * b
  logic [31:0] ab_low_s1;
  logic [31:0] ab_cross0_s1;
  logic [31:0] ab_cross1_s1;
  logic [31:0] ab_high_s1;
  logic [31:0] q_s1;
  logic [31:0] qinv_s1;

  // Stage 2: low word of T and the carry into its high word
  logic [MID_W-1:0] ab_mid;
  logic [31:0] t_low_s2;
  logic [CARRY_W-1:0] t_carry_s2;
  logic [31:0] ab_high_s2;
  logic [31:0] q_s2;
  logic [31:0] qinv_s2;

  // Stage 3: partial products of m, high word of T
  logic [31:0] m_low_s3;
  logic [HALF_W-1:0] m_cross0_s3;
  logic [HALF_W-1:0] m_cross1_s3;
  logic [31:0] t_high_s3;
  logic t_nonzero_s3;
  logic [31:0] q_s3;

  // Stage 4: m = T * qinv mod 2^32
  logic [HALF_W-1:0] m_upper;
  logic [31:0] m_s4;
  logic [31:0] t_high_s4;
  logic t_nonzero_s4;
  logic [31:0] q_s4;

  // Stage 5: partial products of m * q
  // The low half of m * q cancels the low word of T, so only its upper bits
  // feed the carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] mq_low_s5;
  logic [MID_W-1:0] mq_mid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] mq_cross0_s5;
  logic [31:0] mq_cross1_s5;
  logic [31:0] mq_high_s5;
  logic [31:0] t_high_s5;
  logic t_nonzero_s5;
  logic [31:0] q_s5;

  // Stage 6: high words summed, carry out of the low half of m * q
  logic [CARRY_W-1:0] mq_carry_s6;
  logic [31:0] sum_high_s6;
  logic [31:0] q_s6;

  // Stage 7: t and the masked subtraction
  logic [31:0] t_sum;
  logic [32:0] t_minus_q;
  logic [31:0] product_s7;

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], in_valid};
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (in_valid) begin
      ab_low_s1 <= a[15:0] * b[15:0];
      ab_cross0_s1 <= a[15:0] * b[31:16];
      ab_cross1_s1 <= a[31:16] * b[15:0];
      ab_high_s1 <= a[31:16] * b[31:16];
      q_s1 <= q;
      qinv_s1 <= qinv;
    end
  end

  // Stage 2
  assign ab_mid = MID_W'(ab_low_s1[31:16]) + MID_W'(ab_cross0_s1) + MID_W'(ab_cross1_s1);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      t_low_s2 <= {ab_mid[15:0], ab_low_s1[15:0]};
      t_carry_s2 <= ab_mid[MID_W-1:16];
      ab_high_s2 <= ab_high_s1;
      q_s2 <= q_s1;
      qinv_s2 <= qinv_s1;
    end
  end

  // Stage 3: only the low halves of the cross products reach m
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      m_low_s3 <= t_low_s2[15:0] * qinv_s2[15:0];
      m_cross0_s3 <= t_low_s2[15:0] * qinv_s2[31:16];
      m_cross1_s3 <= t_low_s2[31:16] * qinv_s2[15:0];
      t_high_s3 <= ab_high_s2 + 32'(t_carry_s2);
      t_nonzero_s3 <= (t_low_s2 != '0);
      q_s3 <= q_s2;
    end
  end

  // Stage 4
  assign m_upper = m_low_s3[31:16] + m_cross0_s3 + m_cross1_s3;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      m_s4 <= {m_upper, m_low_s3[15:0]};
      t_high_s4 <= t_high_s3;
      t_nonzero_s4 <= t_nonzero_s3;
      q_s4 <= q_s3;
    end
  end

  // Stage 5
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      mq_low_s5 <= m_s4[15:0] * q_s4[15:0];
      mq_cross0_s5 <= m_s4[15:0] * q_s4[31:16];
      mq_cross1_s5 <= m_s4[31:16] * q_s4[15:0];
      mq_high_s5 <= m_s4[31:16] * q_s4[31:16];
      t_high_s5 <= t_high_s4;
      t_nonzero_s5 <= t_nonzero_s4;
      q_s5 <= q_s4;
    end
  end

  // Stage 6: the low words of T and m * q sum to 0 or 2^32, so the carry
  // into t is simply whether the low word of T is nonzero
  assign mq_mid = MID_W'(mq_low_s5[31:16]) + MID_W'(mq_cross0_s5) + MID_W'(mq_cross1_s5);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      mq_carry_s6 <= mq_mid[MID_W-1:16];
      sum_high_s6 <= t_high_s5 + mq_high_s5 + 32'(t_nonzero_s5);
      q_s6 <= q_s5;
    end
  end

  // Stage 7: both sums come from the same registers, so they run side by side
  assign t_sum = sum_high_s6 + 32'(mq_carry_s6);
  assign t_minus_q = 33'(sum_high_s6) + 33'(mq_carry_s6) - 33'(q_s6);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      product_s7 <= t_minus_q[32] ? t_sum : t_minus_q[31:0];
    end
  end

  assign out_valid = valid_q[STAGES];
  assign product   = product_s7;

endmodule
