// Write stream of the RNS sequencer: one write request per output token, at
// the next output tile of the job's walk, and the job's end marker
module apy_rns_write_walk
  import apy_rns_pkg::*;
  import apy_rns_ctrl_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // jobs
    input  rns_job_t       [JOBS-1:0] jobs_seq_job,
    // output tokens
    input  logic                      op_write_token_valid,
    output logic                      write_op_token_pop,
    input  rns_token_t                op_write_token,
    // write requests
    output logic                      ctrl_dma_write_valid,
    input  logic                      dma_ctrl_write_ready,
    output rns_write_req_t            ctrl_dma_write
);

  localparam int unsigned INNER_W = LIMBS_W;

  logic                              loaded_q;
  logic            [    INNER_W-1:0] inner_last_q;
  logic            [    INNER_W-1:0] inner_q;
  logic            [    TILES_W-1:0] tiles_last_q;
  logic            [    TILES_W-1:0] tile_q;
  logic            [   STRIDE_W-1:0] inner_step_q;
  logic            [   STRIDE_W-1:0] limb_step_q;
  logic            [UNIT_ADDR_W-1:0] limb_addr_q;
  logic            [UNIT_ADDR_W-1:0] unit_addr_q;
  logic            [UNIT_ADDR_W-1:0] addr_q;

  // The output group is the only one written
  /* verilator lint_off UNUSEDSIGNAL */
  rns_job_t                          load_job;
  /* verilator lint_on UNUSEDSIGNAL */
  rns_walk_group_t                   load_group;
  logic                              load;
  logic                              write_fire;
  logic                              inner_done;
  logic                              tile_wrap;

  assign load_job = jobs_seq_job[op_write_token.job];
  assign load_group = load_job.group[GROUP_OUT];
  assign load = op_write_token_valid && !loaded_q;

  assign ctrl_dma_write_valid = op_write_token_valid && loaded_q;
  assign write_fire = ctrl_dma_write_valid && dma_ctrl_write_ready;
  assign write_op_token_pop = write_fire;

  always_comb begin
    ctrl_dma_write = '0;
    ctrl_dma_write.job = op_write_token.job;
    ctrl_dma_write.end_marker = op_write_token.end_marker;
    ctrl_dma_write.host_addr = addr_q;
  end

  assign inner_done = inner_q == inner_last_q;
  assign tile_wrap  = tile_q == tiles_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      inner_q  <= '0;
      tile_q   <= '0;
    end else begin
      if (load) begin
        loaded_q <= 1'b1;
        inner_q  <= '0;
        tile_q   <= '0;
      end else if (write_fire && op_write_token.end_marker) begin
        loaded_q <= 1'b0;
      end else if (write_fire) begin
        inner_q <= inner_done ? '0 : inner_q + 1'b1;
        if (inner_done) tile_q <= tile_wrap ? '0 : tile_q + 1'b1;
      end
    end
  end

  // BCONV writes T limbs of one tile per unit, KSIP two polynomials of one
  // limb, LINCOMB one tile
  always_ff @(posedge clk) begin
    if (load) begin
      unique case (load_job.op)
        OP_BCONV: begin
          inner_last_q <= load_job.limbs - 1'b1;
          inner_step_q <= load_group.limb_stride;
        end
        OP_KSIP: begin
          inner_last_q <= INNER_W'(1);
          inner_step_q <= load_group.poly_stride;
        end
        default: begin
          inner_last_q <= '0;
          inner_step_q <= '0;
        end
      endcase
      tiles_last_q <= load_job.tiles - 1'b1;
      limb_step_q  <= load_group.limb_stride;
      limb_addr_q  <= load_group.base;
      unit_addr_q  <= load_group.base;
      addr_q       <= load_group.base;
    end else if (write_fire && !op_write_token.end_marker) begin
      if (!inner_done) begin
        addr_q <= addr_q + UNIT_ADDR_W'(inner_step_q);
      end else if (tile_wrap) begin
        limb_addr_q <= limb_addr_q + UNIT_ADDR_W'(limb_step_q);
        unit_addr_q <= limb_addr_q + UNIT_ADDR_W'(limb_step_q);
        addr_q      <= limb_addr_q + UNIT_ADDR_W'(limb_step_q);
      end else begin
        unit_addr_q <= unit_addr_q + 1'b1;
        addr_q      <= unit_addr_q + 1'b1;
      end
    end
  end

endmodule
