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

  // Adder words hold a sum of three 33-bit rows
  localparam int unsigned SUM_W = 35;
  localparam int unsigned BLOCK_W = 8;

  // Two sum units of four adders each, one on the inputs and one on the
  // product: x + y, x + y - q, x - y and x - y + q
  localparam int unsigned UNITS = 2;
  localparam int unsigned UNIT_IN = 0;
  localparam int unsigned UNIT_OUT = 1;
  localparam int unsigned ADD_SUM = 0;
  localparam int unsigned ADD_SUM_MINUS_Q = 1;
  localparam int unsigned ADD_DIFF = 2;
  localparam int unsigned ADD_DIFF_PLUS_Q = 3;
  localparam int unsigned UNIT_ADDERS = 4;
  localparam int unsigned ADDERS = UNITS * UNIT_ADDERS;
  localparam int unsigned SELECT_COPIES = 4;
  localparam int unsigned SELECT_BITS = 32 / SELECT_COPIES;

  typedef logic [SUM_W-1:0] word_t;

  typedef struct packed {
    word_t sum_row;
    word_t carry_row;
  } word_pair_t;

  typedef struct packed {
    lane_mode_e mode;
    logic       first;
  } lane_ctrl_t;

  // x + y and x - y mod q, and x - y + q left unreduced
  typedef struct packed {
    logic [31:0] add_mod;
    logic [31:0] sub_mod;
    logic [31:0] diff_plus_q;
  } mod_sums_t;

  // 3:2 compressor over whole words
  function automatic word_pair_t carry_save(input word_t x, input word_t y, input word_t z);
    word_pair_t result;
    result.sum_row   = x ^ y ^ z;
    result.carry_row = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction



  logic [INNER:1] valid_q;
  lane_ctrl_t ctrl_q[INNER:1];

  // Copies of the output operand select, each feeding eight bits. keep stops
  // synthesis from joining them.
  (* keep *) logic [SELECT_COPIES-1:0] use_previous_q;
  logic [31:0] side_q[INNER:1];
  logic [31:0] q_q[INNER:1];

  // Sum units
  logic [31:0] unit_x[UNITS];
  logic [31:0] unit_y[UNITS];
  logic [31:0] unit_q[UNITS];
  mod_sums_t unit_sums[UNITS];
  word_t adder_x[ADDERS];
  word_t adder_y[ADDERS];
  logic [ADDERS-1:0] adder_carry_in;
  /* verilator lint_off UNUSEDSIGNAL */
  word_t adder_sum[ADDERS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1 operands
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

  // Output stage
  lane_out_t out_d;
  logic out_valid_q;
  lane_out_t out_data_q;

  // Carry-select adders
  for (genvar adder = 0; adder < ADDERS; adder++) begin : g_adder
    apy_csel_add #(
        .WIDTH  (SUM_W),
        .BLOCK_W(BLOCK_W)
    ) u_add (
        .x       (adder_x[adder]),
        .y       (adder_y[adder]),
        .carry_in(adder_carry_in[adder]),
        .sum     (adder_sum[adder])
    );
  end

  // Differences add the complement and a carry in, in 33 bits where the sign
  // is needed and in 32 where it is not
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    localparam int unsigned BASE = unit * UNIT_ADDERS;
    logic [31:0] y_inverted;
    word_pair_t sum_minus_q_rows;
    word_pair_t diff_plus_q_rows;

    assign y_inverted = ~unit_y[unit];
    assign sum_minus_q_rows = carry_save(
        word_t'(unit_x[unit]), word_t'(unit_y[unit]), word_t'({1'b1, ~unit_q[unit]})
    );
    assign diff_plus_q_rows = carry_save(
        word_t'(unit_x[unit]), word_t'(y_inverted), word_t'(unit_q[unit])
    );

    assign adder_x[BASE+ADD_SUM] = word_t'(unit_x[unit]);
    assign adder_y[BASE+ADD_SUM] = word_t'(unit_y[unit]);
    assign adder_carry_in[BASE+ADD_SUM] = 1'b0;
    assign adder_x[BASE+ADD_SUM_MINUS_Q] = sum_minus_q_rows.sum_row;
    assign adder_y[BASE+ADD_SUM_MINUS_Q] = sum_minus_q_rows.carry_row;
    assign adder_carry_in[BASE+ADD_SUM_MINUS_Q] = 1'b1;
    assign adder_x[BASE+ADD_DIFF] = word_t'(unit_x[unit]);
    assign adder_y[BASE+ADD_DIFF] = word_t'({1'b1, y_inverted});
    assign adder_carry_in[BASE+ADD_DIFF] = 1'b1;
    assign adder_x[BASE+ADD_DIFF_PLUS_Q] = diff_plus_q_rows.sum_row;
    assign adder_y[BASE+ADD_DIFF_PLUS_Q] = diff_plus_q_rows.carry_row;
    assign adder_carry_in[BASE+ADD_DIFF_PLUS_Q] = 1'b1;

    assign unit_sums[unit].add_mod = adder_sum[BASE+ADD_SUM_MINUS_Q][32] ?
        adder_sum[BASE+ADD_SUM][31:0] : adder_sum[BASE+ADD_SUM_MINUS_Q][31:0];
    assign unit_sums[unit].sub_mod = adder_sum[BASE+ADD_DIFF][32] ?
        adder_sum[BASE+ADD_DIFF_PLUS_Q][31:0] : adder_sum[BASE+ADD_DIFF][31:0];
    assign unit_sums[unit].diff_plus_q = adder_sum[BASE+ADD_DIFF_PLUS_Q][31:0];
  end

  // Stage 1 sums from the inputs
  assign unit_x[UNIT_IN] = in_data.a;
  assign unit_y[UNIT_IN] = in_data.b;
  assign unit_q[UNIT_IN] = q;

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
        mul_a_d = unit_sums[UNIT_IN].diff_plus_q;
        mul_b_d = in_data.w;
        side_d  = unit_sums[UNIT_IN].add_mod;
      end
      MODE_SCALE: begin
        mul_b_d = in_data.w;
      end
      MODE_PADD: begin
        side_d = unit_sums[UNIT_IN].add_mod;
      end
      MODE_PSUB: begin
        side_d = unit_sums[UNIT_IN].sub_mod;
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
      use_previous_q <= '0;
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

      // The output stage's operand select is decoded one stage early, because
      // the decode and its fan-out to 32 selects would lead that stage's sums
      if (valid_q[INNER-1]) begin
        use_previous_q <= {SELECT_COPIES{ctrl_q[INNER-1].mode == MODE_MAC2}};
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

  // Output stage sums
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      unit_x[UNIT_OUT][bit_index] = use_previous_q[bit_index/SELECT_BITS] ?
          prev_product_q[bit_index] : side_q[INNER][bit_index];
    end
  end
  assign unit_y[UNIT_OUT] = mul_product;
  assign unit_q[UNIT_OUT] = q_q[INNER];

  // Result selection
  always_comb begin
    out_d = '0;
    unique case (ctrl_q[INNER].mode)
      MODE_CT: begin
        out_d.x = unit_sums[UNIT_OUT].add_mod;
        out_d.y = unit_sums[UNIT_OUT].sub_mod;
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
        out_d.x = ctrl_q[INNER].first ? '0 : unit_sums[UNIT_OUT].add_mod;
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
