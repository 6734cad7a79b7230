// Read stream of the RNS sequencer. It walks the units of one job at a time
// with address accumulators, reserves a unit's tile blocks before its first
// read and each key tile before its read, and passes a token per unit and per
// job end to the operation walker. A unit once begun is always read whole, so
// the operations queued for it find every operand landed, drained or not, and
// its last read is marked so that the DMA can tell when the unit is answered.
module apy_rns_read_walk
  import apy_rns_pkg::*;
  import apy_rns_ctrl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // jobs
    input  logic                        jobs_seq_ready_valid,
    output logic                        seq_jobs_ready_pop,
    input  logic          [  JOB_W-1:0] jobs_seq_ready_job,
    input  rns_job_t      [   JOBS-1:0] jobs_seq_job,
    input  logic          [   JOBS-1:0] jobs_seq_fence_open,
    input  logic          [   JOBS-1:0] ctrl_dma_stop,
    // reads
    output logic                        ctrl_dma_read_valid,
    input  logic                        dma_ctrl_read_ready,
    output rns_read_req_t               ctrl_dma_read,
    // space given back by the MAC array
    input  logic          [TERMS_W-1:0] mac_ctrl_tiles_freed,
    input  logic                        mac_ctrl_key_freed,
    // unit tokens
    output logic                        read_op_token_valid,
    input  logic                        op_read_token_ready,
    output rns_token_t                  read_op_token
);

  localparam int unsigned FREE_BLOCKS_W = $clog2(TILE_BLOCKS + 1);
  localparam int unsigned FREE_KEYS_W = $clog2(KEY_TILES + 1);

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_LOAD,
    READ_UNIT,
    READ_ITEMS,
    READ_END
  } read_state_e;

  typedef enum logic [1:0] {
    PHASE_DATA,
    PHASE_KEY_B,
    PHASE_KEY_A
  } read_phase_e;

  read_state_e                     state_q;
  read_phase_e                     phase_q;
  logic        [        JOB_W-1:0] job_q;
  rns_op_e                         op_q;
  logic                            fence_q;
  logic                            first_unit_q;
  logic        [    SOURCES_W-1:0] items_last_q;
  logic        [    SOURCES_W-1:0] item_q;
  logic        [      TILES_W-1:0] tiles_last_q;
  logic        [      TILES_W-1:0] tile_q;
  logic        [      LIMBS_W-1:0] limbs_last_q;
  logic        [      LIMBS_W-1:0] limb_q;
  logic        [    SOURCES_W-1:0] unit_blocks_q;

  // Address accumulators in 256-byte units
  logic        [     STRIDE_W-1:0] data_limb_step_q;
  logic        [     STRIDE_W-1:0] key_limb_step_q;
  logic        [     STRIDE_W-1:0] data_step_q;
  logic        [       STRIDE_W:0] key_step_q;
  logic        [     STRIDE_W-1:0] key_a_offset_q;
  logic        [  UNIT_ADDR_W-1:0] data_limb_addr_q;
  logic        [  UNIT_ADDR_W-1:0] key_limb_addr_q;
  logic        [  UNIT_ADDR_W-1:0] data_unit_addr_q;
  logic        [  UNIT_ADDR_W-1:0] key_unit_addr_q;
  logic        [  UNIT_ADDR_W-1:0] key_a_addr_q;
  logic        [  UNIT_ADDR_W-1:0] addr_q;

  // Landing space
  logic        [FREE_BLOCKS_W-1:0] blocks_free_q;
  logic        [  FREE_KEYS_W-1:0] keys_free_q;
  logic        [      BLOCK_W-1:0] block_q;

  // The job's fields for its walk; the table and group 2 are read by others
  /* verilator lint_off UNUSEDSIGNAL */
  rns_job_t                        load_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            stopped;
  logic                            reserve;
  logic                            read_fire;
  logic                            key_read;
  logic                            items_done;
  logic                            unit_last;
  logic                            tile_wrap;
  logic                            job_done;
  logic                            unit_done;

  // Address sums
  logic        [       STRIDE_W:0] item_step;
  logic        [  UNIT_ADDR_W-1:0] item_next_addr;
  logic        [  UNIT_ADDR_W-1:0] key_a_next_addr;
  logic        [  UNIT_ADDR_W-1:0] data_base;
  logic        [     STRIDE_W-1:0] data_step;
  logic        [  UNIT_ADDR_W-1:0] data_next_addr;
  logic        [  UNIT_ADDR_W-1:0] key_base;
  logic        [     STRIDE_W-1:0] key_step;
  logic        [  UNIT_ADDR_W-1:0] key_next_addr;

  assign load_job = jobs_seq_job[job_q];
  assign stopped = ctrl_dma_stop[job_q];
  assign key_read = phase_q != PHASE_DATA;

  assign seq_jobs_ready_pop = (state_q == READ_IDLE) && jobs_seq_ready_valid;

  // A unit begins with its blocks reserved and its token passed on
  assign reserve = (state_q == READ_UNIT) && !stopped &&
      (!(fence_q && first_unit_q) || jobs_seq_fence_open[job_q]) &&
      (blocks_free_q >= FREE_BLOCKS_W'(unit_blocks_q)) && op_read_token_ready;

  assign read_op_token_valid = reserve || (state_q == READ_END);
  assign read_op_token = '{job: job_q, end_marker: state_q == READ_END};

  // Reads of the unit
  assign ctrl_dma_read_valid = (state_q == READ_ITEMS) && (!key_read || (keys_free_q != '0));
  assign read_fire = ctrl_dma_read_valid && dma_ctrl_read_ready;

  always_comb begin
    ctrl_dma_read = '0;
    ctrl_dma_read.job = job_q;
    ctrl_dma_read.dest = key_read ? READ_KEY : READ_TILE;
    ctrl_dma_read.block = key_read ? '0 : block_q;
    ctrl_dma_read.unit_last = unit_last;
    ctrl_dma_read.host_addr = addr_q;
  end

  assign items_done = item_q == items_last_q;
  assign unit_last  = items_done && ((op_q != OP_KSIP) || (phase_q == PHASE_KEY_A));
  assign tile_wrap  = tile_q == tiles_last_q;
  assign job_done   = tile_wrap && (limb_q == limbs_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= READ_IDLE;
      phase_q      <= PHASE_DATA;
      job_q        <= '0;
      first_unit_q <= 1'b0;
      item_q       <= '0;
      tile_q       <= '0;
      limb_q       <= '0;
    end else begin
      unique case (state_q)
        READ_IDLE: begin
          if (jobs_seq_ready_valid) begin
            job_q   <= jobs_seq_ready_job;
            state_q <= READ_LOAD;
          end
        end
        READ_LOAD: begin
          first_unit_q <= 1'b1;
          tile_q       <= '0;
          limb_q       <= '0;
          state_q      <= READ_UNIT;
        end
        READ_UNIT: begin
          if (stopped) begin
            state_q <= READ_END;
          end else if (reserve) begin
            first_unit_q <= 1'b0;
            phase_q      <= PHASE_DATA;
            item_q       <= '0;
            state_q      <= READ_ITEMS;
          end
        end
        READ_ITEMS: begin
          if (read_fire) begin
            item_q <= items_done ? '0 : item_q + 1'b1;
            if (items_done && (op_q == OP_KSIP) && (phase_q != PHASE_KEY_A)) begin
              phase_q <= (phase_q == PHASE_DATA) ? PHASE_KEY_B : PHASE_KEY_A;
            end else if (items_done) begin
              tile_q <= tile_wrap ? '0 : tile_q + 1'b1;
              if (tile_wrap) limb_q <= limb_q + 1'b1;
              state_q <= job_done ? READ_END : READ_UNIT;
            end
          end
        end
        READ_END: begin
          if (op_read_token_ready) state_q <= READ_IDLE;
        end
        default: state_q <= READ_IDLE;
      endcase
    end
  end

  // Next item of the unit, the KSIP key's A polynomial, and the next unit:
  // the next tile of the limb or the first tile of the next limb
  assign unit_done = read_fire && unit_last;
  assign item_step = key_read ? key_step_q : (STRIDE_W + 1)'(data_step_q);
  assign data_base = tile_wrap ? data_limb_addr_q : data_unit_addr_q;
  assign data_step = tile_wrap ? data_limb_step_q : '0;
  assign key_base  = tile_wrap ? key_limb_addr_q : key_unit_addr_q;
  assign key_step  = tile_wrap ? key_limb_step_q : '0;

  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_item_addr (
      .x       (addr_q),
      .y       (UNIT_ADDR_W'(item_step)),
      .carry_in(1'b0),
      .sum     (item_next_addr)
  );

  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_key_a_addr (
      .x       (key_unit_addr_q),
      .y       (UNIT_ADDR_W'(key_a_offset_q)),
      .carry_in(1'b0),
      .sum     (key_a_next_addr)
  );

  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_data_addr (
      .x       (data_base),
      .y       (UNIT_ADDR_W'(data_step)),
      .carry_in(!tile_wrap),
      .sum     (data_next_addr)
  );

  apy_csel_add #(
      .WIDTH(UNIT_ADDR_W)
  ) u_key_addr (
      .x       (key_base),
      .y       (UNIT_ADDR_W'(key_step)),
      .carry_in(!tile_wrap),
      .sum     (key_next_addr)
  );

  // Job fields and address walk
  always_ff @(posedge clk) begin
    if (state_q == READ_LOAD) begin
      op_q <= load_job.op;
      fence_q <= load_job.fence;
      items_last_q <= load_job.terms - 1'b1;
      unit_blocks_q <= load_job.terms;
      tiles_last_q <= load_job.tiles - 1'b1;
      limbs_last_q <= (load_job.op == OP_BCONV) ? '0 : load_job.limbs - 1'b1;
      data_limb_step_q <= load_job.group[GROUP_IN].limb_stride;
      key_limb_step_q <= load_job.group[GROUP_KEY].limb_stride;
      data_step_q <= (load_job.op == OP_BCONV) ? load_job.group[GROUP_IN].limb_stride :
          load_job.group[GROUP_IN].poly_stride;
      key_step_q <= {load_job.group[GROUP_KEY].poly_stride, 1'b0};
      key_a_offset_q <= load_job.group[GROUP_KEY].poly_stride;
      data_limb_addr_q <= load_job.group[GROUP_IN].base;
      data_unit_addr_q <= load_job.group[GROUP_IN].base;
      key_limb_addr_q <= load_job.group[GROUP_KEY].base;
      key_unit_addr_q <= load_job.group[GROUP_KEY].base;
    end

    if (reserve) begin
      addr_q <= data_unit_addr_q;
      key_a_addr_q <= key_a_next_addr;
    end else if (read_fire) begin
      if (items_done && (phase_q == PHASE_DATA)) addr_q <= key_unit_addr_q;
      else if (items_done && (phase_q == PHASE_KEY_B)) addr_q <= key_a_addr_q;
      else addr_q <= item_next_addr;
    end

    if (unit_done) begin
      data_unit_addr_q <= data_next_addr;
      key_unit_addr_q  <= key_next_addr;
      if (tile_wrap) begin
        data_limb_addr_q <= data_next_addr;
        key_limb_addr_q  <= key_next_addr;
      end
    end
  end

  // Tile blocks in ring order and key tiles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_free_q <= FREE_BLOCKS_W'(TILE_BLOCKS);
      keys_free_q   <= FREE_KEYS_W'(KEY_TILES);
      block_q       <= '0;
    end else begin
      blocks_free_q <= blocks_free_q + FREE_BLOCKS_W'(mac_ctrl_tiles_freed) -
          (reserve ? FREE_BLOCKS_W'(unit_blocks_q) : '0);
      keys_free_q <= keys_free_q + FREE_KEYS_W'(mac_ctrl_key_freed) -
          FREE_KEYS_W'(read_fire && key_read);
      if (read_fire && !key_read) block_q <= block_q + 1'b1;
    end
  end

endmodule
