// Operation stream of the RNS sequencer. Each unit token from the read walker
// becomes the unit's block operations, and each job end becomes an end marker.
// BCONV sends a unit's second pass only after the next unit's first pass, so
// that the lanes have work while the first pass is written back. Every
// operation to the output buffer, and every end marker, passes a token on to
// the write walker.
module apy_rns_op_walk
  import apy_rns_pkg::*;
  import apy_rns_ctrl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // jobs
    input  rns_job_t   [JOBS-1:0] jobs_seq_job,
    input  logic       [JOBS-1:0] jobs_seq_slot,
    // unit tokens
    input  logic                  read_op_token_valid,
    output logic                  op_read_token_pop,
    input  rns_token_t            read_op_token,
    // operations
    output logic                  ctrl_mac_op_valid,
    input  logic                  mac_ctrl_op_ready,
    output rns_op_t               ctrl_mac_op,
    // output tokens
    output logic                  op_write_token_valid,
    input  logic                  write_op_token_ready,
    output rns_token_t            op_write_token
);

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_FIRST,
    OP_SECOND,
    OP_KEY_B,
    OP_KEY_A,
    OP_COMBINE,
    OP_END
  } op_state_e;

  op_state_e                   state_q;
  logic                        loaded_q;
  logic      [      JOB_W-1:0] job_q;
  rns_op_e                     op_q;
  logic                        slot_q;
  logic      [  SOURCES_W-1:0] terms_q;
  logic      [  SOURCES_W-1:0] terms_last_q;
  logic      [    LIMBS_W-1:0] targets_last_q;
  logic      [    TILES_W-1:0] tiles_last_q;
  logic      [    TILES_W-1:0] tile_q;
  logic      [   RECORD_W-1:0] limb_q;
  logic      [TABLE_ROW_W-1:0] matrix_start_q;
  logic      [TABLE_ROW_W-1:0] matrix_step_q;

  // Unit being issued, and the BCONV unit whose second pass is still owed
  logic      [    BLOCK_W-1:0] block_next_q;
  logic      [    BLOCK_W-1:0] unit_block_q;
  logic                        owed_q;
  logic      [    BLOCK_W-1:0] owed_block_q;
  logic                        ending_q;
  logic      [    LIMBS_W-1:0] index_q;
  logic      [   RECORD_W-1:0] record_q;
  logic      [TABLE_ROW_W-1:0] matrix_row_q;

  // The job's walk reads its sizes, operation and slot only
  /* verilator lint_off UNUSEDSIGNAL */
  rns_job_t                    load_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        load;
  logic                        take;
  logic                        to_output;
  logic                        op_fire;
  logic                        first_done;
  logic                        second_done;
  logic                        tile_wrap;

  assign load_job = jobs_seq_job[read_op_token.job];
  assign load = (state_q == OP_IDLE) && read_op_token_valid && !loaded_q;
  assign take = (state_q == OP_IDLE) && read_op_token_valid && loaded_q;
  assign op_read_token_pop = take;

  // Operations that produce an output block, and the end marker, need a token slot
  assign to_output = (state_q == OP_SECOND) || (state_q == OP_KEY_B) || (state_q == OP_KEY_A) ||
      (state_q == OP_COMBINE) || (state_q == OP_END);
  assign ctrl_mac_op_valid = (state_q != OP_IDLE) && (!to_output || write_op_token_ready);
  assign op_fire = ctrl_mac_op_valid && mac_ctrl_op_ready;
  assign op_write_token_valid = op_fire && to_output;
  assign op_write_token = '{job: job_q, end_marker: state_q == OP_END};

  assign first_done = index_q == LIMBS_W'(terms_last_q);
  assign second_done = index_q == targets_last_q;
  assign tile_wrap = tile_q == tiles_last_q;

  always_comb begin
    ctrl_mac_op = '0;
    ctrl_mac_op.job = job_q;
    ctrl_mac_op.slot = slot_q;
    unique case (state_q)
      OP_FIRST: begin
        ctrl_mac_op.block = unit_block_q + BLOCK_W'(index_q);
        ctrl_mac_op.terms = TERMS_W'(1);
        ctrl_mac_op.b_source = B_RECORD;
        ctrl_mac_op.record = record_q;
        ctrl_mac_op.writeback = 1'b1;
      end
      OP_SECOND: begin
        ctrl_mac_op.block = owed_block_q;
        ctrl_mac_op.terms = TERMS_W'(terms_q);
        ctrl_mac_op.b_source = B_MATRIX;
        ctrl_mac_op.record = record_q;
        ctrl_mac_op.matrix_row = matrix_row_q;
        ctrl_mac_op.after_writeback = 1'b1;
        ctrl_mac_op.release_blocks = second_done;
      end
      OP_KEY_B, OP_KEY_A: begin
        ctrl_mac_op.block = unit_block_q;
        ctrl_mac_op.terms = TERMS_W'(terms_q);
        ctrl_mac_op.b_source = B_KEY;
        ctrl_mac_op.record = limb_q;
        ctrl_mac_op.release_blocks = state_q == OP_KEY_A;
      end
      OP_COMBINE: begin
        ctrl_mac_op.block = unit_block_q;
        ctrl_mac_op.terms = TERMS_W'(terms_q);
        ctrl_mac_op.b_source = B_RECORD;
        ctrl_mac_op.record = limb_q;
        ctrl_mac_op.release_blocks = 1'b1;
      end
      OP_END:  ctrl_mac_op.end_marker = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= OP_IDLE;
      loaded_q     <= 1'b0;
      job_q        <= '0;
      block_next_q <= '0;
      owed_q       <= 1'b0;
      ending_q     <= 1'b0;
      index_q      <= '0;
      tile_q       <= '0;
      limb_q       <= '0;
    end else begin
      unique case (state_q)
        OP_IDLE: begin
          if (load) begin
            loaded_q <= 1'b1;
            job_q    <= read_op_token.job;
            tile_q   <= '0;
            limb_q   <= '0;
          end else if (take && read_op_token.end_marker) begin
            ending_q <= 1'b1;
            index_q  <= '0;
            state_q  <= owed_q ? OP_SECOND : OP_END;
          end else if (take) begin
            ending_q     <= 1'b0;
            index_q      <= '0;
            unit_block_q <= block_next_q;
            block_next_q <= block_next_q + BLOCK_W'(terms_q);
            unique case (op_q)
              OP_BCONV: state_q <= OP_FIRST;
              OP_KSIP:  state_q <= OP_KEY_B;
              default:  state_q <= OP_COMBINE;
            endcase
          end
        end
        OP_FIRST: begin
          if (op_fire) begin
            index_q <= first_done ? '0 : index_q + 1'b1;
            if (first_done) begin
              owed_q  <= 1'b1;
              state_q <= owed_q ? OP_SECOND : OP_IDLE;
              if (!owed_q) owed_block_q <= unit_block_q;
            end
          end
        end
        OP_SECOND: begin
          if (op_fire) begin
            index_q <= second_done ? '0 : index_q + 1'b1;
            if (second_done) begin
              owed_block_q <= unit_block_q;
              owed_q <= !ending_q;
              state_q <= ending_q ? OP_END : OP_IDLE;
            end
          end
        end
        OP_KEY_B: begin
          if (op_fire) state_q <= OP_KEY_A;
        end
        OP_KEY_A, OP_COMBINE: begin
          if (op_fire) begin
            tile_q <= tile_wrap ? '0 : tile_q + 1'b1;
            if (tile_wrap) limb_q <= limb_q + 1'b1;
            state_q <= OP_IDLE;
          end
        end
        OP_END: begin
          if (op_fire) begin
            loaded_q <= 1'b0;
            owed_q   <= 1'b0;
            ending_q <= 1'b0;
            state_q  <= OP_IDLE;
          end
        end
        default: state_q <= OP_IDLE;
      endcase
    end
  end

  // Record and matrix row of each operation: first pass i, second pass S + j
  always_ff @(posedge clk) begin
    if (load) begin
      op_q <= load_job.op;
      slot_q <= jobs_seq_slot[read_op_token.job];
      terms_q <= load_job.terms;
      terms_last_q <= load_job.terms - 1'b1;
      targets_last_q <= load_job.limbs - 1'b1;
      tiles_last_q <= load_job.tiles - 1'b1;
      matrix_start_q <= record_rows(RECORD_W'(load_job.terms) + RECORD_W'(load_job.limbs));
      matrix_step_q <= matrix_rows_per_target(load_job.terms);
    end

    if (take) begin
      record_q <= read_op_token.end_marker ? RECORD_W'(terms_q) : '0;
      matrix_row_q <= matrix_start_q;
    end else if ((state_q == OP_FIRST) && op_fire) begin
      record_q <= first_done ? RECORD_W'(terms_q) : record_q + 1'b1;
      matrix_row_q <= matrix_start_q;
    end else if ((state_q == OP_SECOND) && op_fire) begin
      record_q <= record_q + 1'b1;
      matrix_row_q <= matrix_row_q + matrix_step_q;
    end
  end

endmodule
