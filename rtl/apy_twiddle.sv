// Twiddle store: two seed tables behind RAM wrappers and one Montgomery
// multiplier per lane. A lookup splits each index k into k_lo (the low
// ceil(L/2) bits) and k_hi (the rest), reads the rows of A[k_lo] and B[k_hi]
// in stage 1, picks each lane's entries in stage 2, forms
// zeta[k] = mont(A[k_lo], B[k_hi]) in stages 3 to 9 and negates it by mask in
// stage 10. The indices of one lookup lie in one aligned group of eight, so
// they share k_hi and one row of eight A entries.
module apy_twiddle #(
    parameter int unsigned LANES = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // seed beats from the mover: addr = {buffer, beat[3:0]}
    input  logic                   mover_twid_seed_valid,
    input  logic [      4:0]       mover_twid_seed_addr,
    input  logic [    255:0]       mover_twid_seed_data,
    // lookup from the compute pipeline
    input  logic                   exec_twid_req_valid,
    input  logic                   exec_twid_req_buffer,
    input  logic [      3:0]       exec_twid_req_layers,
    input  logic [     31:0]       exec_twid_req_q,
    input  logic [     31:0]       exec_twid_req_qinv,
    input  logic [LANES-1:0][11:0] exec_twid_req_index,
    input  logic [LANES-1:0]       exec_twid_req_negate,
    output logic                   twid_exec_rsp_valid,
    output logic [LANES-1:0][31:0] twid_exec_rsp_w
);

  import apy_pkg::*;

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned ROWS = SEED_BEATS / 2;
  localparam int unsigned ROW_ENTRIES = BEAT_W / COEF_W;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ENTRY_W = $clog2(ROW_ENTRIES);
  localparam int unsigned SEED_W = $clog2(SEED_ENTRIES);

  // Stages 1 to INNER carry control, the output register is stage TWID_LATENCY
  localparam int unsigned INNER = TWID_LATENCY - 1;

  localparam int unsigned TABLE_DEPTH = BUFFERS * ROWS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS = COEF_W / BLOCK_W;

  typedef logic [ROW_ENTRIES-1:0][COEF_W-1:0] seed_row_t;

  // Seed tables, one row per beat
  logic write_buffer;
  logic write_b_table;
  logic [ROW_W-1:0] write_row;
  logic [TABLE_ADDR_W-1:0] write_addr;

  // Index split
  logic [ROW_W-1:0] a_row;
  logic [SEED_W-1:0] b_entry;
  seed_row_t a_row_s1;
  seed_row_t b_row_s1;

  // Pipeline around the multipliers
  logic [INNER:1] valid_q;
  logic [31:0] q_q[INNER:1];
  logic [LANES-1:0] negate_q[INNER:1];
  logic [LANES-1:0][ENTRY_W-1:0] a_entry_s1;
  logic [ENTRY_W-1:0] b_entry_s1;
  logic [31:0] qinv_s1;
  logic [LANES-1:0][31:0] seed_a_s2;
  logic [31:0] qinv_s2;

  // One copy of the B entry per lane, so that each register feeds one
  // multiplier only. keep stops synthesis from joining the copies.
  (* keep *) logic [LANES-1:0][31:0] seed_b_s2;

  // Multiplier results and stage 10. Every multiplier's valid repeats
  // valid_q[INNER], and only the checker reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] mul_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][31:0] zeta;
  logic [LANES-1:0][31:0] w_d;
  logic rsp_valid_q;
  logic [LANES-1:0][31:0] rsp_w_q;

  // Seed writes. A lookup in the cycle of a write reads the row as it was
  // before the write.
  assign write_buffer = mover_twid_seed_addr[4];
  assign write_b_table = mover_twid_seed_addr[3];
  assign write_row = mover_twid_seed_addr[ROW_W-1:0];
  assign write_addr = {write_buffer, write_row};

  // Shared row of A and entry of B, taken from lane 0. k_lo has ceil(L/2)
  // bits. Layer counts below 5 or above 12 are refused before a job runs, so
  // they share the nearest setting.
  always_comb begin
    if (exec_twid_req_layers <= 4'd6) begin
      a_row   = 3'd0;
      b_entry = exec_twid_req_index[0][8:3];
    end else if (exec_twid_req_layers <= 4'd8) begin
      a_row   = {2'd0, exec_twid_req_index[0][3]};
      b_entry = exec_twid_req_index[0][9:4];
    end else if (exec_twid_req_layers <= 4'd10) begin
      a_row   = {1'd0, exec_twid_req_index[0][4:3]};
      b_entry = exec_twid_req_index[0][10:5];
    end else begin
      a_row   = exec_twid_req_index[0][5:3];
      b_entry = exec_twid_req_index[0][11:6];
    end
  end

  // Stage 1 reads
  apy_ram_1r1w #(
      .DEPTH (TABLE_DEPTH),
      .WIDTH (BEAT_W),
      .MASK_W(1)
  ) u_seed_a (
      .clk         (clk),
      .read_enable (exec_twid_req_valid),
      .read_addr   ({exec_twid_req_buffer, a_row}),
      .read_data   (a_row_s1),
      .write_enable(mover_twid_seed_valid && !write_b_table),
      .write_addr  (write_addr),
      .write_data  (mover_twid_seed_data),
      .write_mask  (1'b1)
  );

  apy_ram_1r1w #(
      .DEPTH (TABLE_DEPTH),
      .WIDTH (BEAT_W),
      .MASK_W(1)
  ) u_seed_b (
      .clk         (clk),
      .read_enable (exec_twid_req_valid),
      .read_addr   ({exec_twid_req_buffer, b_entry[ENTRY_W+:ROW_W]}),
      .read_data   (b_row_s1),
      .write_enable(mover_twid_seed_valid && write_b_table),
      .write_addr  (write_addr),
      .write_data  (mover_twid_seed_data),
      .write_mask  (1'b1)
  );

  // Control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[INNER-1:1], exec_twid_req_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (exec_twid_req_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        a_entry_s1[lane] <= exec_twid_req_index[lane][ENTRY_W-1:0];
      end
      b_entry_s1 <= b_entry[ENTRY_W-1:0];
      qinv_s1 <= exec_twid_req_qinv;
      q_q[1] <= exec_twid_req_q;
      negate_q[1] <= exec_twid_req_negate;
    end
    for (int unsigned stage = 2; stage <= INNER; stage++) begin
      if (valid_q[stage-1]) begin
        q_q[stage] <= q_q[stage-1];
        negate_q[stage] <= negate_q[stage-1];
      end
    end
  end

  // Stage 2, each lane picks its own entry of the shared A row
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        seed_a_s2[lane] <= a_row_s1[a_entry_s1[lane]];
        seed_b_s2[lane] <= b_row_s1[b_entry_s1];
      end
      qinv_s2 <= qinv_s1;
    end
  end

  // Stages 3 to 9
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    apy_mont_mul u_mont_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[2]),
        .a        (seed_a_s2[lane]),
        .b        (seed_b_s2[lane]),
        .q        (q_q[2]),
        .qinv     (qinv_s2),
        .out_valid(mul_valid[lane]),
        .product  (zeta[lane])
    );

    // q - zeta = q + ~zeta + 1, in a carry-select adder of eight-bit blocks.
    // The block sums are kept because synthesis would otherwise rebuild the
    // whole sum to its own timing guess, with no room for the chip's wires.
    logic [31:0] zeta_inverted;
    logic [31:0] negated;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BLOCKS:0] block_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    (* keep *) logic [BLOCKS-1:0][BLOCK_W:0] plain;
    (* keep *) logic [BLOCKS-1:0][BLOCK_W:0] carried;

    assign zeta_inverted  = ~zeta[lane];
    assign block_carry[0] = 1'b1;

    for (genvar block = 0; block < BLOCKS; block++) begin : g_block
      assign plain[block] = (BLOCK_W + 1)'(q_q[INNER][block*BLOCK_W+:BLOCK_W]) +
          (BLOCK_W + 1)'(zeta_inverted[block*BLOCK_W+:BLOCK_W]);
      assign carried[block] = (BLOCK_W + 1)'(q_q[INNER][block*BLOCK_W+:BLOCK_W]) +
          (BLOCK_W + 1)'(zeta_inverted[block*BLOCK_W+:BLOCK_W]) + (BLOCK_W + 1)'(1);
      assign negated[block*BLOCK_W+:BLOCK_W] = block_carry[block] ?
          carried[block][BLOCK_W-1:0] : plain[block][BLOCK_W-1:0];
      assign block_carry[block+1] = block_carry[block] ?
          carried[block][BLOCK_W] : plain[block][BLOCK_W];
    end

    // Negation by mask, which leaves zeta = 0 at 0
    assign w_d[lane] = (negate_q[INNER][lane] && (zeta[lane] != '0)) ? negated : zeta[lane];
  end

  // Stage 10
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= valid_q[INNER];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[INNER]) begin
      rsp_w_q <= w_d;
    end
  end

  assign twid_exec_rsp_valid = rsp_valid_q;
  assign twid_exec_rsp_w = rsp_w_q;

endmodule
