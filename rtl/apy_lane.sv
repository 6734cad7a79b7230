// Butterfly lane: CT and GS butterflies and the pointwise modes, nine stages
// in every mode. Stage 1 picks the multiplier operands and does the additions
// that need no product, the Montgomery multiplier takes stages 2 to 8, and
// stage 9 does the additions that need the product. Every result is corrected
// to [0, q) by mask, and q and qinv are taken with each input.
module apy_lane (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  apy_pkg::lane_in_t         in_data,
    input  logic               [31:0] q,
    input  logic               [31:0] qinv,
    output logic                      out_valid,
    output apy_pkg::lane_out_t        out_data
);

  import apy_pkg::*;

  // Stages 1 to INNER carry control and side data, the output register is
  // stage LANE_LATENCY
  localparam int unsigned INNER = LANE_LATENCY - 1;

  typedef struct packed {
    lane_mode_e mode;
    logic       first;
  } lane_ctrl_t;

  logic [INNER:1] valid_q;
  lane_ctrl_t ctrl_q[INNER:1];
  logic [31:0] side_q[INNER:1];
  logic [31:0] q_q[INNER:1];

  // Stage 1 operands and sums
  logic [31:0] in_sum;
  logic [32:0] in_sum_minus_q;
  logic [32:0] in_diff;
  logic [31:0] in_diff_plus_q;
  logic [31:0] in_add_mod;
  logic [31:0] in_sub_mod;
  logic [31:0] mul_a_d;
  logic [31:0] mul_b_d;
  logic [31:0] side_d;
  logic [31:0] mul_a_s1;
  logic [31:0] mul_b_s1;
  logic [31:0] qinv_s1;

  // Multiplier result
  logic mul_valid;
  logic [31:0] mul_product;
  logic [31:0] prev_product_q;

  // Stage 9 sums
  logic [31:0] out_u;
  logic [31:0] out_sum;
  logic [32:0] out_sum_minus_q;
  logic [32:0] out_diff;
  logic [31:0] out_diff_plus_q;
  logic [31:0] out_add_mod;
  logic [31:0] out_sub_mod;
  lane_out_t out_d;
  logic out_valid_q;
  lane_out_t out_data_q;

  // Stage 1 sums from the inputs
  assign in_sum = in_data.a + in_data.b;
  assign in_sum_minus_q = 33'(in_data.a) + 33'(in_data.b) - 33'(q);
  assign in_diff = 33'(in_data.a) - 33'(in_data.b);
  assign in_diff_plus_q = in_data.a - in_data.b + q;
  assign in_add_mod = in_sum_minus_q[32] ? in_sum : in_sum_minus_q[31:0];
  assign in_sub_mod = in_diff[32] ? in_diff_plus_q : in_diff[31:0];

  // Operand routing. GS multiplies a - b + q, which lies in [1, 2q) and is
  // left unreduced because the multiplier accepts one operand below 2q.
  always_comb begin
    mul_a_d = in_data.a;
    mul_b_d = in_data.b;
    side_d  = '0;
    unique case (in_data.mode)
      MODE_CT: begin
        mul_a_d = in_data.w;
        mul_b_d = in_data.b;
        side_d  = in_data.a;
      end
      MODE_GS: begin
        mul_a_d = in_diff_plus_q;
        mul_b_d = in_data.w;
        side_d  = in_add_mod;
      end
      MODE_SCALE: begin
        mul_b_d = in_data.w;
      end
      MODE_PADD: begin
        side_d = in_add_mod;
      end
      MODE_PSUB: begin
        side_d = in_sub_mod;
      end
      default: begin
      end
    endcase
  end

  // Control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int unsigned stage = 1; stage <= INNER; stage++) begin
        ctrl_q[stage] <= '{mode: MODE_CT, first: 1'b0};
      end
    end else begin
      valid_q <= {valid_q[INNER-1:1], in_valid};
      if (in_valid) begin
        ctrl_q[1] <= '{mode: in_data.mode, first: in_data.first};
      end
      for (int unsigned stage = 2; stage <= INNER; stage++) begin
        if (valid_q[stage-1]) begin
          ctrl_q[stage] <= ctrl_q[stage-1];
        end
      end
    end
  end

  // Data pipeline
  always_ff @(posedge clk) begin
    if (in_valid) begin
      mul_a_s1 <= mul_a_d;
      mul_b_s1 <= mul_b_d;
      qinv_s1 <= qinv;
      side_q[1] <= side_d;
      q_q[1] <= q;
    end
    for (int unsigned stage = 2; stage <= INNER; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
        q_q[stage] <= q_q[stage-1];
      end
    end
  end

  // Multiplier, stages 2 to 8
  apy_mont_mul u_mont_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[1]),
      .a        (mul_a_s1),
      .b        (mul_b_s1),
      .q        (q_q[1]),
      .qinv     (qinv_s1),
      .out_valid(mul_valid),
      .product  (mul_product)
  );

  // MAC2 adds the product of the previous valid input
  always_ff @(posedge clk) begin
    if (mul_valid) begin
      prev_product_q <= mul_product;
    end
  end

  // Stage 9 sums
  assign out_u = (ctrl_q[INNER].mode == MODE_MAC2) ? prev_product_q : side_q[INNER];
  assign out_sum = out_u + mul_product;
  assign out_sum_minus_q = 33'(out_u) + 33'(mul_product) - 33'(q_q[INNER]);
  assign out_diff = 33'(out_u) - 33'(mul_product);
  assign out_diff_plus_q = out_u - mul_product + q_q[INNER];
  assign out_add_mod = out_sum_minus_q[32] ? out_sum : out_sum_minus_q[31:0];
  assign out_sub_mod = out_diff[32] ? out_diff_plus_q : out_diff[31:0];

  // Result selection
  always_comb begin
    out_d = '0;
    unique case (ctrl_q[INNER].mode)
      MODE_CT: begin
        out_d.x = out_add_mod;
        out_d.y = out_sub_mod;
      end
      MODE_GS: begin
        out_d.x = side_q[INNER];
        out_d.y = mul_product;
      end
      MODE_PMUL, MODE_SCALE: begin
        out_d.x = mul_product;
      end
      MODE_PADD, MODE_PSUB: begin
        out_d.x = side_q[INNER];
      end
      MODE_MAC2: begin
        out_d.x = ctrl_q[INNER].first ? '0 : out_add_mod;
      end
      default: begin
      end
    endcase
  end

  // Stage 9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid) begin
      out_data_q <= out_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
