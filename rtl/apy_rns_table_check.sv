// Range check of one landed table. It walks the table one step a cycle: a
// record step reads the row of one record and checks its modulus, p * p' and
// its constants, and for a BCONV target it keeps p_j, which the matrix steps
// that follow compare each w'_ij against. The number of steps is S + T (1 +
// ceil(S / 8)) for BCONV and E otherwise, so the answer comes a fixed number
// of cycles after the start for given sizes.
module apy_rns_table_check
  import apy_pkg::*;
  import apy_rns_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // next check of the queue
    input  logic                               queue_check_valid,
    output logic                               check_queue_ready,
    input  rns_table_check_t                   queue_check,
    // row reads of the slot under check, data one cycle later
    output logic                               check_ram_read_valid,
    output logic                               check_ram_read_slot,
    output logic             [TABLE_ROW_W-1:0] check_ram_read_row,
    input  logic             [     BEAT_W-1:0] ram_check_read_data,
    // answer
    output logic                               table_ctrl_checked_valid,
    output logic                               table_ctrl_checked_slot,
    output logic                               table_ctrl_checked_error
);

  localparam int unsigned HALF_W = COEF_W / 2;
  localparam int unsigned RECORDS_PER_ROW = BEAT_WORDS / RECORD_WORDS;
  localparam int unsigned MATRIX_LEFT_W = $clog2(MAX_SOURCES / BEAT_WORDS);
  localparam int unsigned COUNT_W = RECORD_W + 1;
  localparam int unsigned WORD_SEL_W = $clog2(BEAT_WORDS);
  localparam logic [COEF_W-1:0] MODULUS_LIMIT = COEF_W'(1) << (COEF_W - 1);

  typedef logic [COEF_W-1:0] word_t;

  typedef struct packed {
    word_t sum_row;
    word_t carry_row;
  } word_pair_t;

  typedef struct packed {
    logic [HALF_W-1:0] sum_row;
    logic [HALF_W-1:0] carry_row;
  } half_pair_t;

  // Step of the walk as it travels down the pipeline
  typedef struct packed {
    logic                  matrix;
    logic                  half;
    logic                  target;
    logic                  check_constant0;
    logic                  check_constant1;
    logic [BEAT_WORDS-1:0] word_mask;
    logic                  first;
    logic                  last;
    logic                  slot;
  } step_t;

  function automatic word_pair_t compress(input word_t x, input word_t y, input word_t z);
    word_pair_t result;
    result.sum_row   = x ^ y ^ z;
    result.carry_row = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // Walk state
  logic                           running_q;
  logic                           in_matrix_q;
  logic                           first_q;
  logic       [      COUNT_W-1:0] record_q;
  logic       [MATRIX_LEFT_W-1:0] matrix_left_q;
  logic       [  TABLE_ROW_W-1:0] matrix_row_q;

  // Sizes of the check
  logic                           slot_q;
  logic                           bconv_q;
  logic                           lincomb_q;
  logic                           two_operands_q;
  logic       [      COUNT_W-1:0] sources_q;
  logic       [      COUNT_W-1:0] records_last_q;
  logic       [MATRIX_LEFT_W-1:0] matrix_last_q;
  logic       [   BEAT_WORDS-1:0] last_mask_q;

  logic                           start;
  logic       [      COUNT_W-1:0] start_sources;
  logic       [      COUNT_W-1:0] start_records;
  logic       [    SOURCES_W-1:0] start_sources_less_one;
  step_t                          step;
  logic                           step_source;
  logic                           record_end;
  logic                           matrix_end;

  // Pipeline: s1 read issued, s2 row, s3 partial products, s4 product
  logic                           valid_s1;
  logic                           valid_s2;
  logic                           valid_s3;
  logic                           valid_s4;
  step_t                          step_s1;
  step_t                          step_s2;
  logic       [       BEAT_W-1:0] row_s2;
  logic                           record_s3;
  logic                           bad_s3;
  logic                           first_s3;
  logic                           last_s3;
  logic                           slot_s3;
  word_pair_t                     low_s3;
  half_pair_t                     cross0_s3;
  half_pair_t                     cross1_s3;
  logic                           record_s4;
  logic                           bad_s4;
  logic                           first_s4;
  logic                           last_s4;
  logic                           slot_s4;
  word_t                          product_s4;
  word_t                          target_modulus_q;
  logic                           error_q;

  // Start and the sizes it takes
  assign check_queue_ready = !running_q || step.last;
  assign start = queue_check_valid && check_queue_ready;
  assign start_sources = COUNT_W'(queue_check.terms);
  assign start_records = (queue_check.op == OP_BCONV) ?
      COUNT_W'(queue_check.terms) + COUNT_W'(queue_check.limbs) : COUNT_W'(queue_check.limbs);
  assign start_sources_less_one = queue_check.terms - 1'b1;

  // Step of this cycle
  assign step_source = bconv_q && (record_q < sources_q);
  assign record_end = (record_q == records_last_q);
  assign matrix_end = (matrix_left_q == '0);

  always_comb begin
    step.matrix = in_matrix_q;
    step.half = record_q[0];
    step.target = bconv_q && !step_source && !in_matrix_q;
    step.check_constant0 = step_source || lincomb_q;
    step.check_constant1 = lincomb_q && two_operands_q;
    step.word_mask = matrix_end ? last_mask_q : '1;
    step.first = first_q;
    step.last = record_end && (in_matrix_q ? matrix_end : !step.target);
    step.slot = slot_q;
  end

  assign check_ram_read_valid = running_q;
  assign check_ram_read_slot  = slot_q;
  assign check_ram_read_row   = in_matrix_q ? matrix_row_q : TABLE_ROW_W'(record_q >> 1);

  // Walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      in_matrix_q <= 1'b0;
      first_q <= 1'b0;
      record_q <= '0;
      matrix_left_q <= '0;
      matrix_row_q <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      in_matrix_q <= 1'b0;
      first_q <= 1'b1;
      record_q <= '0;
      matrix_left_q <= '0;
      matrix_row_q <= record_rows(start_records);
    end else if (running_q) begin
      first_q <= 1'b0;
      if (step.last) running_q <= 1'b0;
      if (in_matrix_q) begin
        matrix_row_q <= matrix_row_q + 1'b1;
        if (matrix_end) begin
          in_matrix_q <= 1'b0;
          record_q <= record_q + 1'b1;
        end else begin
          matrix_left_q <= matrix_left_q - 1'b1;
        end
      end else if (step.target) begin
        in_matrix_q   <= 1'b1;
        matrix_left_q <= matrix_last_q;
      end else begin
        record_q <= record_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= 1'b0;
      bconv_q <= 1'b0;
      lincomb_q <= 1'b0;
      two_operands_q <= 1'b0;
      sources_q <= '0;
      records_last_q <= '0;
      matrix_last_q <= '0;
      last_mask_q <= '0;
    end else if (start) begin
      slot_q <= queue_check.slot;
      bconv_q <= (queue_check.op == OP_BCONV);
      lincomb_q <= (queue_check.op == OP_LINCOMB);
      two_operands_q <= (queue_check.terms == SOURCES_W'(MAX_OPERANDS));
      sources_q <= start_sources;
      records_last_q <= start_records - 1'b1;
      matrix_last_q <= MATRIX_LEFT_W'(start_sources_less_one >> WORD_SEL_W);
      last_mask_q <= ~((BEAT_WORDS'('1) << start_sources_less_one[WORD_SEL_W-1:0]) << 1);
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= running_q;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // s1, s2: the row arrives and is registered before any logic, because the
  // register file's read data comes late in the cycle
  always_ff @(posedge clk) begin
    if (running_q) step_s1 <= step;
    if (valid_s1) begin
      step_s2 <= step_s1;
      row_s2  <= ram_check_read_data;
    end
  end

  // s2: range rules, constants, matrix words and the partial products of p * p'
  word_t      [RECORD_WORDS-1:0] record_words;
  word_t      [  BEAT_WORDS-1:0] row_words;
  word_t                         modulus;
  word_t                         inverse;
  logic                          modulus_bad;
  logic                          constant0_bad;
  logic                          constant1_bad;
  logic       [  BEAT_WORDS-1:0] word_too_large;
  logic                          record_bad;
  logic                          matrix_bad;
  word_pair_t                    low_rows;
  word_pair_t                    cross0_rows;
  word_pair_t                    cross1_rows;

  assign row_words = row_s2;
  assign record_words = step_s2.half ? row_s2[BEAT_W-1:BEAT_W/RECORDS_PER_ROW] :
      row_s2[BEAT_W/RECORDS_PER_ROW-1:0];
  assign modulus = record_words[0];
  assign inverse = record_words[1];

  // p odd and in [3, 2^31): with bit 0 set, p >= 3 is p != 1
  assign modulus_bad = !modulus[0] || (modulus >= MODULUS_LIMIT) || (modulus[COEF_W-1:1] == '0);
  assign constant0_bad = step_s2.check_constant0 && (record_words[2] >= modulus);
  assign constant1_bad = step_s2.check_constant1 && (record_words[3] >= modulus);
  assign record_bad = modulus_bad || constant0_bad || constant1_bad;

  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_matrix_word
    assign word_too_large[word] = step_s2.word_mask[word] && (row_words[word] >= target_modulus_q);
  end
  assign matrix_bad = |word_too_large;

  // Low word of p * p': the low product and the low halves of the two cross
  // products
  apy_mul_half #(
      .HALF_W(HALF_W)
  ) u_mul_low (
      .x        (modulus[HALF_W-1:0]),
      .y        (inverse[HALF_W-1:0]),
      .sum_row  (low_rows.sum_row),
      .carry_row(low_rows.carry_row)
  );

  apy_mul_half #(
      .HALF_W(HALF_W)
  ) u_mul_cross0 (
      .x        (modulus[HALF_W-1:0]),
      .y        (inverse[COEF_W-1:HALF_W]),
      .sum_row  (cross0_rows.sum_row),
      .carry_row(cross0_rows.carry_row)
  );

  apy_mul_half #(
      .HALF_W(HALF_W)
  ) u_mul_cross1 (
      .x        (modulus[COEF_W-1:HALF_W]),
      .y        (inverse[HALF_W-1:0]),
      .sum_row  (cross1_rows.sum_row),
      .carry_row(cross1_rows.carry_row)
  );

  always_ff @(posedge clk) begin
    if (valid_s2 && step_s2.target) target_modulus_q <= modulus;
    if (valid_s2) begin
      record_s3 <= !step_s2.matrix;
      bad_s3 <= step_s2.matrix ? matrix_bad : record_bad;
      first_s3 <= step_s2.first;
      last_s3 <= step_s2.last;
      slot_s3 <= step_s2.slot;
      low_s3 <= low_rows;
      cross0_s3 <= '{
          sum_row: cross0_rows.sum_row[HALF_W-1:0],
          carry_row: cross0_rows.carry_row[HALF_W-1:0]
      };
      cross1_s3 <= '{
          sum_row: cross1_rows.sum_row[HALF_W-1:0],
          carry_row: cross1_rows.carry_row[HALF_W-1:0]
      };
    end
  end

  // s3: six rows to two, then one carry-select add, all mod 2^32
  word_pair_t first_rows;
  word_pair_t second_rows;
  word_pair_t third_rows;
  word_pair_t product_rows;
  word_t      product;

  assign first_rows = compress(low_s3.sum_row, low_s3.carry_row, {cross0_s3.sum_row, HALF_W'(0)});
  assign second_rows = compress(
      {
        cross0_s3.carry_row, HALF_W'(0)
      },
      {
        cross1_s3.sum_row, HALF_W'(0)
      },
      {
        cross1_s3.carry_row, HALF_W'(0)
      }
  );
  assign third_rows = compress(first_rows.sum_row, first_rows.carry_row, second_rows.sum_row);
  assign product_rows = compress(third_rows.sum_row, third_rows.carry_row, second_rows.carry_row);

  apy_csel_add #(
      .WIDTH  (COEF_W),
      .BLOCK_W(8)
  ) u_product_add (
      .x       (product_rows.sum_row),
      .y       (product_rows.carry_row),
      .carry_in(1'b0),
      .sum     (product)
  );

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      record_s4 <= record_s3;
      bad_s4 <= bad_s3;
      first_s4 <= first_s3;
      last_s4 <= last_s3;
      slot_s4 <= slot_s3;
      product_s4 <= product;
    end
  end

  // s4: p * p' must be 2^32 - 1, then the error of the whole table
  logic step_error;
  logic table_error;

  assign step_error  = bad_s4 || (record_s4 && (product_s4 != '1));
  assign table_error = (error_q && !first_s4) || step_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      table_ctrl_checked_valid <= 1'b0;
      table_ctrl_checked_slot <= 1'b0;
      table_ctrl_checked_error <= 1'b0;
    end else begin
      if (valid_s4) error_q <= table_error;
      table_ctrl_checked_valid <= valid_s4 && last_s4;
      if (valid_s4 && last_s4) begin
        table_ctrl_checked_slot  <= slot_s4;
        table_ctrl_checked_error <= table_error;
      end
    end
  end

endmodule
