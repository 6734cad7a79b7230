// Write stream of the RNS sequencer: one write request per output token, at
// the next output tile of the job's walk, and the job's end marker. Requests
// leave from a register that takes a token only while empty, which keeps the
// token FIFO and the job table out of the DMA's issue path at one request
// every two cycles, well above the rate of the output blocks. A unit's writes
// are taken only once the DMA has answered every read of that unit, because an
// output may overwrite the unit's own inputs.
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
    // units whose reads are all answered
    input  logic                      dma_ctrl_unit_answered,
    // write requests
    output logic                      ctrl_dma_write_valid,
    input  logic                      dma_ctrl_write_ready,
    output rns_write_req_t            ctrl_dma_write
);

  localparam int unsigned INNER_W = LIMBS_W;
  // The unit being written runs at most a tile ring of units ahead of the
  // answers and at most a tile ring and an output buffer behind them, so the
  // difference of the two counts is read by its sign
  localparam int unsigned UNIT_COUNT_W = $clog2(TILE_BLOCKS + OUT_BLOCKS) + 1;

  logic                               loaded_q;
  logic            [     INNER_W-1:0] inner_last_q;
  logic            [     INNER_W-1:0] inner_q;
  logic            [     TILES_W-1:0] tiles_last_q;
  logic            [     TILES_W-1:0] tile_q;
  logic            [    STRIDE_W-1:0] inner_step_q;
  logic            [    STRIDE_W-1:0] limb_step_q;
  logic            [ UNIT_ADDR_W-1:0] limb_addr_q;
  logic            [ UNIT_ADDR_W-1:0] unit_addr_q;
  logic            [ UNIT_ADDR_W-1:0] addr_q;
  logic                               request_valid_q;
  rns_write_req_t                     request_q;
  logic            [UNIT_COUNT_W-1:0] units_answered_q;
  logic            [UNIT_COUNT_W-1:0] unit_end_q;
  logic            [UNIT_COUNT_W-1:0] unit_margin;
  logic                               unit_answered;

  // The output group is the only one written
  /* verilator lint_off UNUSEDSIGNAL */
  rns_job_t                           load_job;
  /* verilator lint_on UNUSEDSIGNAL */
  rns_walk_group_t                    load_group;
  logic                               load;
  logic                               take;
  logic                               advance;
  logic                               write_fire;
  logic                               inner_done;
  logic                               tile_wrap;
  logic            [ UNIT_ADDR_W-1:0] inner_next_addr;
  logic            [ UNIT_ADDR_W-1:0] tile_next_addr;
  logic            [ UNIT_ADDR_W-1:0] limb_next_addr;
  logic            [ UNIT_ADDR_W-1:0] unit_next_addr;

  assign load_job = jobs_seq_job[op_write_token.job];
  assign load_group = load_job.group[GROUP_OUT];
  assign load = op_write_token_valid && !loaded_q;

  assign take = op_write_token_valid && loaded_q && !request_valid_q &&
      (op_write_token.end_marker || unit_answered);
  assign advance = take && !op_write_token.end_marker;
  assign write_op_token_pop = take;

  // Request register
  assign ctrl_dma_write_valid = request_valid_q;
  assign ctrl_dma_write = request_q;
  assign write_fire = request_valid_q && dma_ctrl_write_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      request_q       <= '0;
    end else begin
      if (take) begin
        request_valid_q <= 1'b1;
        request_q <= '{
            job: op_write_token.job,
            end_marker: op_write_token.end_marker,
            host_addr: addr_q
        };
      end else if (write_fire) begin
        request_valid_q <= 1'b0;
      end
    end
  end

  // Units answered by the DMA, against the count of units up to the one being
  // written, across jobs in walk order
  assign unit_margin   = units_answered_q - unit_end_q;
  assign unit_answered = !unit_margin[UNIT_COUNT_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_answered_q <= '0;
      unit_end_q       <= UNIT_COUNT_W'(1);
    end else begin
      if (dma_ctrl_unit_answered) units_answered_q <= units_answered_q + 1'b1;
      if (advance && inner_done) unit_end_q <= unit_end_q + 1'b1;
    end
  end

  // Tile and inner counters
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
      end else if (take && op_write_token.end_marker) begin
        loaded_q <= 1'b0;
      end else if (advance) begin
        inner_q <= inner_done ? '0 : inner_q + 1'b1;
        if (inner_done) tile_q <= tile_wrap ? '0 : tile_q + 1'b1;
      end
    end
  end

  // Next address: the next inner step, the next tile of the unit, or the
  // first tile of the next limb. The three sums run from registers, and only
  // the result is selected, because the counter compares fan out too far to
  // steer the adder's inputs.
  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_inner_addr (
      .x       (addr_q),
      .y       (UNIT_ADDR_W'(inner_step_q)),
      .carry_in(1'b0),
      .sum     (inner_next_addr)
  );

  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_tile_addr (
      .x       (unit_addr_q),
      .y       ('0),
      .carry_in(1'b1),
      .sum     (tile_next_addr)
  );

  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_limb_addr (
      .x       (limb_addr_q),
      .y       (UNIT_ADDR_W'(limb_step_q)),
      .carry_in(1'b0),
      .sum     (limb_next_addr)
  );

  assign unit_next_addr = tile_wrap ? limb_next_addr : tile_next_addr;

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
    end else if (advance) begin
      addr_q <= inner_done ? unit_next_addr : inner_next_addr;
      if (inner_done) unit_addr_q <= unit_next_addr;
      if (inner_done && tile_wrap) limb_addr_q <= limb_next_addr;
    end
  end

endmodule
