// Montgomery product a * b * 2^-WIDTH mod q over seven stages, one product a
// cycle. The datapath is 32 bits wide, and the proofs build it at 12.
// We split each 32x32 product into 16x16 partial products registered in one
// stage and summed in the next, so no stage holds more than one multiply or
// one carry-propagate add. One operand must be in [0, q) and the other in
// [0, 2q), which keeps t below 2q, and a final subtraction by mask makes it
// canonical. q and qinv travel with their operands, so every cycle may use a
// different modulus.
module apy_mont_mul #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic [WIDTH-1:0] q,
    input  logic [WIDTH-1:0] qinv,
    output logic             out_valid,
    output logic [WIDTH-1:0] product
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned HALF_W = WIDTH / 2;
  localparam int unsigned CARRY_W = HALF_W + 2;
  localparam int unsigned MID_W = WIDTH + 2;

  logic [STAGES:1] valid_q;

  // Stage 1: partial products of a * b
  logic [WIDTH-1:0] ab_low_s1;
  logic [WIDTH-1:0] ab_cross0_s1;
  logic [WIDTH-1:0] ab_cross1_s1;
  logic [WIDTH-1:0] ab_high_s1;
  logic [WIDTH-1:0] q_s1;
  logic [WIDTH-1:0] qinv_s1;

  // Stage 2: low word of T and the carry into its high word
  logic [MID_W-1:0] ab_mid;
  logic [WIDTH-1:0] t_low_s2;
  logic [CARRY_W-1:0] t_carry_s2;
  logic [WIDTH-1:0] ab_high_s2;
  logic [WIDTH-1:0] q_s2;
  logic [WIDTH-1:0] qinv_s2;

  // Second copies of the low halves that two products of stage 3 read, so
  // that each register feeds one product only. keep stops synthesis from
  // joining the copies.
  (* keep *) logic [HALF_W-1:0] t_low_copy_s2;
  (* keep *) logic [HALF_W-1:0] qinv_copy_s2;

  // Stage 3: partial products of m, high word of T
  logic [WIDTH-1:0] m_low_s3;
  logic [HALF_W-1:0] m_cross0_s3;
  logic [HALF_W-1:0] m_cross1_s3;
  logic [WIDTH-1:0] t_high_s3;
  logic t_nonzero_s3;
  logic [WIDTH-1:0] q_s3;

  // Stage 4: m = T * qinv mod 2^WIDTH
  logic [HALF_W-1:0] m_upper;
  logic [WIDTH-1:0] m_s4;
  logic [WIDTH-1:0] t_high_s4;
  logic t_nonzero_s4;
  logic [WIDTH-1:0] q_s4;

  // Second copies of the operands of stage 5, as for stage 3
  (* keep *) logic [WIDTH-1:0] m_copy_s4;
  (* keep *) logic [WIDTH-1:0] q_copy_s4;

  // Stage 5: partial products of m * q
  // The low half of m * q cancels the low word of T, so only its upper bits
  // feed the carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mq_low_s5;
  logic [MID_W-1:0] mq_mid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WIDTH-1:0] mq_cross0_s5;
  logic [WIDTH-1:0] mq_cross1_s5;
  logic [WIDTH-1:0] mq_high_s5;
  logic [WIDTH-1:0] t_high_s5;
  logic t_nonzero_s5;
  logic [WIDTH-1:0] q_s5;

  // Stage 6: high words summed, carry out of the low half of m * q
  logic [CARRY_W-1:0] mq_carry_s6;
  logic [WIDTH-1:0] sum_high_s6;
  logic [WIDTH-1:0] q_s6;

  // Stage 7: t and the masked subtraction
  logic [WIDTH-1:0] t_sum;
  logic [WIDTH:0] t_minus_q;
  logic [WIDTH-1:0] product_s7;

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
      ab_low_s1 <= a[HALF_W-1:0] * b[HALF_W-1:0];
      ab_cross0_s1 <= a[HALF_W-1:0] * b[WIDTH-1:HALF_W];
      ab_cross1_s1 <= a[WIDTH-1:HALF_W] * b[HALF_W-1:0];
      ab_high_s1 <= a[WIDTH-1:HALF_W] * b[WIDTH-1:HALF_W];
      q_s1 <= q;
      qinv_s1 <= qinv;
    end
  end

  // Stage 2
  assign ab_mid = MID_W'(ab_low_s1[WIDTH-1:HALF_W]) + MID_W'(ab_cross0_s1) + MID_W'(ab_cross1_s1);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      t_low_s2 <= {ab_mid[HALF_W-1:0], ab_low_s1[HALF_W-1:0]};
      t_low_copy_s2 <= ab_low_s1[HALF_W-1:0];
      t_carry_s2 <= ab_mid[MID_W-1:HALF_W];
      ab_high_s2 <= ab_high_s1;
      q_s2 <= q_s1;
      qinv_s2 <= qinv_s1;
      qinv_copy_s2 <= qinv_s1[HALF_W-1:0];
    end
  end

  // Stage 3: only the low halves of the cross products reach m
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      m_low_s3 <= t_low_s2[HALF_W-1:0] * qinv_s2[HALF_W-1:0];
      m_cross0_s3 <= t_low_copy_s2 * qinv_s2[WIDTH-1:HALF_W];
      m_cross1_s3 <= t_low_s2[WIDTH-1:HALF_W] * qinv_copy_s2;
      t_high_s3 <= ab_high_s2 + WIDTH'(t_carry_s2);
      t_nonzero_s3 <= (t_low_s2 != '0);
      q_s3 <= q_s2;
    end
  end

  // Stage 4
  assign m_upper = m_low_s3[WIDTH-1:HALF_W] + m_cross0_s3 + m_cross1_s3;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      m_s4 <= {m_upper, m_low_s3[HALF_W-1:0]};
      m_copy_s4 <= {m_upper, m_low_s3[HALF_W-1:0]};
      t_high_s4 <= t_high_s3;
      t_nonzero_s4 <= t_nonzero_s3;
      q_s4 <= q_s3;
      q_copy_s4 <= q_s3;
    end
  end

  // Stage 5
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      mq_low_s5 <= m_s4[HALF_W-1:0] * q_s4[HALF_W-1:0];
      mq_cross0_s5 <= m_copy_s4[HALF_W-1:0] * q_copy_s4[WIDTH-1:HALF_W];
      mq_cross1_s5 <= m_copy_s4[WIDTH-1:HALF_W] * q_copy_s4[HALF_W-1:0];
      mq_high_s5 <= m_s4[WIDTH-1:HALF_W] * q_s4[WIDTH-1:HALF_W];
      t_high_s5 <= t_high_s4;
      t_nonzero_s5 <= t_nonzero_s4;
      q_s5 <= q_s4;
    end
  end

  // Stage 6: the low words of T and m * q sum to 0 or 2^WIDTH, so the carry
  // into t is simply whether the low word of T is nonzero
  assign mq_mid = MID_W'(mq_low_s5[WIDTH-1:HALF_W]) + MID_W'(mq_cross0_s5) + MID_W'(mq_cross1_s5);

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      mq_carry_s6 <= mq_mid[MID_W-1:HALF_W];
      sum_high_s6 <= t_high_s5 + mq_high_s5 + WIDTH'(t_nonzero_s5);
      q_s6 <= q_s5;
    end
  end

  // Stage 7: both sums come from the same registers, so they run side by side
  assign t_sum = sum_high_s6 + WIDTH'(mq_carry_s6);
  assign t_minus_q = (WIDTH + 1)'(sum_high_s6) + (WIDTH + 1)'(mq_carry_s6) - (WIDTH + 1)'(q_s6);

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      product_s7 <= t_minus_q[WIDTH] ? t_sum : t_minus_q[WIDTH-1:0];
    end
  end

  assign out_valid = valid_q[STAGES];
  assign product   = product_s7;

endmodule
