// Jobs of the RNS block from descriptor to completion. Fetched descriptors are
// checked and wait in a queue of four, then take the next of four job indices in
// fetch order. The table stage gives each started job a table slot, reads its
// table in bursts of eight rows and has it checked, and hands good jobs to the
// sequencer. Jobs end in index order and their completions queue for the ring engine.
module apy_rns_jobs
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;
  import apy_rns_ctrl_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // ring engine
    input  logic                                        ring_jobs_push_valid,
    input  logic             [              LINE_W-1:0] ring_jobs_push_desc,
    input  logic             [              RING_W-1:0] ring_jobs_push_ring,
    output logic             [$clog2(DESC_DEPTH+1)-1:0] jobs_ring_desc_count,
    input  logic             [               RINGS-1:0] ring_jobs_aborting,
    output logic                                        jobs_ring_cq_valid,
    input  logic                                        ring_jobs_cq_pop,
    output compl_entry_t                                jobs_ring_cq_entry,
    // table reads and checks
    output logic                                        ctrl_dma_table_valid,
    input  logic                                        dma_ctrl_table_ready,
    output rns_table_req_t                              ctrl_dma_table,
    input  logic                                        dma_ctrl_table_done_valid,
    input  rns_job_event_t                              dma_ctrl_table_done,
    output logic                                        ctrl_table_check_valid,
    output rns_table_check_t                            ctrl_table_check,
    input  logic                                        table_ctrl_checked_valid,
    input  logic                                        table_ctrl_checked_slot,
    input  logic                                        table_ctrl_checked_error,
    // job events and stops
    input  logic                                        dma_ctrl_data_error_valid,
    // A data error event is an error by itself, so its error bit is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rns_job_event_t                              dma_ctrl_data_error,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        dma_ctrl_writes_done_valid,
    input  rns_job_event_t                              dma_ctrl_writes_done,
    input  logic                                        mac_ctrl_job_done_valid,
    input  logic             [               JOB_W-1:0] mac_ctrl_job_done_job,
    output logic             [                JOBS-1:0] ctrl_dma_stop,
    // sequencer
    output logic                                        jobs_seq_ready_valid,
    input  logic                                        seq_jobs_ready_pop,
    output logic             [               JOB_W-1:0] jobs_seq_ready_job,
    output rns_job_t         [                JOBS-1:0] jobs_seq_job,
    output logic             [                JOBS-1:0] jobs_seq_slot,
    output logic             [                JOBS-1:0] jobs_seq_fence_open
);

  localparam int unsigned COMPL_DEPTH = 4;
  localparam int unsigned JOB_COUNT_W = $clog2(JOBS + 1);
  localparam int unsigned TABLE_BURST_ROWS = 8;

  // Descriptor check
  // The reserved bits and the fields an operation does not use are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  rns_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  rns_job_t  decoded;
  logic      op_bconv;
  logic      op_ksip;
  logic      op_lincomb;
  logic      tiles_ok;
  logic      terms_ok;
  logic      limbs_ok;
  logic      align_ok;
  logic      two_operands;

  assign desc = ring_jobs_push_desc;
  assign op_bconv = desc.control.op == OP_BCONV;
  assign op_ksip = desc.control.op == OP_KSIP;
  assign op_lincomb = desc.control.op == OP_LINCOMB;
  assign two_operands = desc.control.terms == 6'd2;

  assign tiles_ok = (desc.control.tiles != '0) && (desc.control.tiles <= 11'(MAX_TILES));
  assign terms_ok = (desc.control.terms != '0) &&
      ((op_bconv && (desc.control.terms <= 6'(MAX_SOURCES))) ||
       (op_ksip && (desc.control.terms <= 6'(MAX_DIGITS))) ||
       (op_lincomb && (desc.control.terms <= 6'(MAX_OPERANDS))));
  assign limbs_ok = (desc.control.limbs != '0) && (desc.control.limbs <= 7'(MAX_LIMBS));

  always_comb begin
    align_ok = (desc.table_addr[7:0] == '0);
    align_ok &= (desc.group[GROUP_IN].base[7:0] == '0);
    align_ok &= (desc.group[GROUP_IN].limb_stride[7:0] == '0);
    align_ok &= (desc.group[GROUP_OUT].base[7:0] == '0);
    align_ok &= (desc.group[GROUP_OUT].limb_stride[7:0] == '0);
    if (op_ksip) begin
      align_ok &= (desc.group[GROUP_IN].poly_stride[7:0] == '0);
      align_ok &= (desc.group[GROUP_KEY].base[7:0] == '0);
      align_ok &= (desc.group[GROUP_KEY].limb_stride[7:0] == '0);
      align_ok &= (desc.group[GROUP_KEY].poly_stride[7:0] == '0);
      align_ok &= (desc.group[GROUP_OUT].poly_stride[7:0] == '0);
    end
    if (op_lincomb && two_operands) begin
      align_ok &= (desc.group[GROUP_IN].poly_stride[7:0] == '0);
    end
  end

  always_comb begin
    decoded = '0;
    decoded.job_tag = desc.job_tag;
    decoded.ring = ring_jobs_push_ring;
    decoded.desc_error = !((op_bconv || op_ksip || op_lincomb) && tiles_ok && terms_ok &&
                           limbs_ok && align_ok);
    decoded.op = rns_op_e'(desc.control.op);
    decoded.fence = desc.control.fence;
    decoded.tiles = desc.control.tiles;
    decoded.terms = desc.control.terms;
    decoded.limbs = desc.control.limbs;
    decoded.table_addr = desc.table_addr[63:8];
    for (int unsigned group = 0; group < GROUPS; group++) begin
      decoded.group[group].base = desc.group[group].base[63:8];
      decoded.group[group].limb_stride = desc.group[group].limb_stride[31:8];
      decoded.group[group].poly_stride = desc.group[group].poly_stride[31:8];
    end
  end

  // Descriptor queue. The ring engine reserves an entry before each read, so
  // the push never meets a full queue.
  logic     desc_head_valid;
  logic     desc_head_pop;
  rns_job_t desc_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     desc_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH($bits(rns_job_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ring_jobs_push_valid),
      .push_ready(desc_push_ready),
      .push_data (decoded),
      .pop_valid (desc_head_valid),
      .pop_ready (desc_head_pop),
      .pop_data  (desc_head),
      .count     (jobs_ring_desc_count)
  );

  // Job table
  rns_job_t [    JOBS-1:0] job_q;
  logic     [    JOBS-1:0] valid_q;
  logic     [    JOBS-1:0] started_q;
  logic     [    JOBS-1:0] ended_q;
  logic     [    JOBS-1:0] walked_q;
  logic     [    JOBS-1:0] mac_done_q;
  logic     [    JOBS-1:0] writes_done_q;
  logic     [    JOBS-1:0] stop_q;
  logic     [    JOBS-1:0] slot_q;
  logic     [         7:0] status_q      [JOBS];
  logic     [CYCLES_W-1:0] start_q       [JOBS];
  logic     [   JOB_W-1:0] head_q;
  logic     [   JOB_W-1:0] tail_q;
  logic     [CYCLES_W-1:0] cycle_q;
  logic     [    JOBS-1:0] finished;
  logic                    admit;
  logic                    admit_start;
  logic                    admit_aborted;
  logic                    complete;

  // Table stage results
  logic                    stage_end;
  logic     [   JOB_W-1:0] stage_job_q;
  logic     [         7:0] stage_status;
  logic                    stage_walk;

  for (genvar job = 0; job < JOBS; job++) begin : g_finished
    assign finished[job] = ended_q[job] || (walked_q[job] && mac_done_q[job] && writes_done_q[job]);
  end

  assign admit = desc_head_valid && !valid_q[tail_q];
  assign admit_aborted = ring_jobs_aborting[desc_head.ring];
  assign admit_start = !desc_head.desc_error && !admit_aborted;
  assign desc_head_pop = admit;

  // Job events
  for (genvar job = 0; job < JOBS; job++) begin : g_job
    logic admit_own;
    logic stage_own;
    logic data_error_own;
    logic writes_done_own;
    logic mac_done_own;
    logic abort_own;
    logic complete_own;

    assign admit_own = admit && (tail_q == JOB_W'(job));
    assign stage_own = stage_end && (stage_job_q == JOB_W'(job));
    assign complete_own = complete && (head_q == JOB_W'(job));
    assign data_error_own = dma_ctrl_data_error_valid && (dma_ctrl_data_error.job == JOB_W'(job));
    assign writes_done_own = dma_ctrl_writes_done_valid &&
        (dma_ctrl_writes_done.job == JOB_W'(job));
    assign mac_done_own = mac_ctrl_job_done_valid && (mac_ctrl_job_done_job == JOB_W'(job));
    assign abort_own = valid_q[job] && started_q[job] && !finished[job] &&
        ring_jobs_aborting[job_q[job].ring];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[job]       <= 1'b0;
        started_q[job]     <= 1'b0;
        ended_q[job]       <= 1'b0;
        walked_q[job]      <= 1'b0;
        mac_done_q[job]    <= 1'b0;
        writes_done_q[job] <= 1'b0;
        stop_q[job]        <= 1'b0;
        status_q[job]      <= STATUS_OK;
      end else if (admit_own) begin
        valid_q[job] <= 1'b1;
        started_q[job] <= admit_start;
        ended_q[job] <= !admit_start;
        walked_q[job] <= 1'b0;
        mac_done_q[job] <= 1'b0;
        writes_done_q[job] <= 1'b0;
        stop_q[job] <= 1'b0;
        status_q[job]      <= desc_head.desc_error ? STATUS_DESC_ERROR :
            admit_aborted ? STATUS_ABORTED : STATUS_OK;
      end else begin
        if (complete_own) valid_q[job] <= 1'b0;
        if (complete_own) stop_q[job] <= 1'b0;
        else if (data_error_own || abort_own) stop_q[job] <= 1'b1;

        // The first cause of a stop gives the status
        if (stage_own && (stage_status != STATUS_OK) && (status_q[job] == STATUS_OK)) begin
          status_q[job] <= stage_status;
        end else if (!stop_q[job] && abort_own) begin
          status_q[job] <= STATUS_ABORTED;
        end else if ((data_error_own || (writes_done_own && dma_ctrl_writes_done.error)) &&
                     (status_q[job] == STATUS_OK)) begin
          status_q[job] <= STATUS_BUS_ERROR;
        end

        if (stage_own) begin
          ended_q[job]  <= !stage_walk;
          walked_q[job] <= stage_walk;
        end
        if (mac_done_own) mac_done_q[job] <= 1'b1;
        if (writes_done_own) writes_done_q[job] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (admit_own) begin
        job_q[job]   <= desc_head;
        start_q[job] <= cycle_q;
      end
    end
  end

  assign ctrl_dma_stop = stop_q;
  assign jobs_seq_job  = job_q;
  assign jobs_seq_slot = slot_q;

  // A fenced job reads once every older job has had its write responses
  for (genvar job = 0; job < JOBS; job++) begin : g_fence
    logic [JOB_W-1:0] age;
    logic [ JOBS-1:0] older_open;

    assign age = JOB_W'(job) - head_q;

    for (genvar other = 0; other < JOBS; other++) begin : g_other
      logic [JOB_W-1:0] other_age;

      assign other_age = JOB_W'(other) - head_q;
      assign older_open[other] = valid_q[other] && (other_age < age) &&
          !(finished[other] || writes_done_q[other]);
    end

    assign jobs_seq_fence_open[job] = older_open == '0;
  end

  // Admission, completion and the cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (admit) tail_q <= tail_q + 1'b1;
      if (complete) head_q <= head_q + 1'b1;
    end
  end

  // Started jobs wait for the table stage in start order
  logic                   table_queue_valid;
  logic                   table_queue_pop;
  logic [      JOB_W-1:0] table_queue_job;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   table_queue_ready;
  logic [JOB_COUNT_W-1:0] table_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_table_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(admit && admit_start),
      .push_ready(table_queue_ready),
      .push_data (tail_q),
      .pop_valid (table_queue_valid),
      .pop_ready (table_queue_pop),
      .pop_data  (table_queue_job),
      .count     (table_queue_count)
  );

  // Table stage
  typedef enum logic [2:0] {
    STAGE_IDLE,
    STAGE_SLOT,
    STAGE_READ,
    STAGE_DONE,
    STAGE_CHECK,
    STAGE_CHECKED
  } stage_state_e;

  stage_state_e                   stage_state_q;
  logic         [TABLE_SLOTS-1:0] slot_busy_q;
  logic                           stage_slot_q;
  logic         [TABLE_ROW_W-1:0] stage_row_q;
  logic         [TABLE_ROW_W-1:0] stage_left_q;
  logic         [UNIT_ADDR_W-1:0] stage_addr_q;
  logic                           stage_last;
  logic                           stage_slot_free;
  logic                           stage_free_slot;
  // The record and matrix sizes are read from the job in the stage only
  /* verilator lint_off UNUSEDSIGNAL */
  rns_job_t                       stage_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [TABLE_ROW_W-1:0] stage_rows;
  logic         [TABLE_ROW_W-1:0] matrix_rows;
  logic         [TABLE_ROW_W-1:0] target_rows;
  logic         [  TABLE_ROW_W:0] target_count;
  logic                           stage_stopped;
  logic                           table_fire;
  logic                           done_own;
  logic                           checked_own;

  assign stage_job = job_q[stage_job_q];
  assign stage_stopped = stop_q[stage_job_q];
  assign stage_slot_free = slot_busy_q != '1;
  assign stage_free_slot = slot_busy_q[0];

  // T targets of ceil(S / 8) rows each, by shift and add
  assign target_rows = matrix_rows_per_target(stage_job.terms);
  assign target_count = (TABLE_ROW_W + 1)'(stage_job.limbs);
  always_comb begin
    matrix_rows = '0;
    for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
      if (target_rows[bit_index]) matrix_rows += TABLE_ROW_W'(target_count << bit_index);
    end
  end

  always_comb begin
    if (stage_job.op == OP_BCONV) begin
      stage_rows = record_rows(RECORD_W'(stage_job.terms) + RECORD_W'(stage_job.limbs)) +
          matrix_rows;
    end else begin
      stage_rows = record_rows((RECORD_W + 1)'(stage_job.limbs));
    end
  end

  assign stage_last = stage_left_q <= TABLE_ROW_W'(TABLE_BURST_ROWS);
  assign table_fire = ctrl_dma_table_valid && dma_ctrl_table_ready;
  assign done_own = dma_ctrl_table_done_valid && (dma_ctrl_table_done.job == stage_job_q);
  assign checked_own = table_ctrl_checked_valid && (table_ctrl_checked_slot == stage_slot_q);

  always_comb begin
    ctrl_dma_table = '0;
    ctrl_dma_table.job = stage_job_q;
    ctrl_dma_table.slot = stage_slot_q;
    ctrl_dma_table.row = stage_row_q;
    ctrl_dma_table.beats_minus_one = stage_last ? 3'(stage_left_q - 1'b1) : 3'd7;
    ctrl_dma_table.last = stage_last;
    ctrl_dma_table.host_addr = stage_addr_q;
  end

  assign ctrl_dma_table_valid   = stage_state_q == STAGE_READ;
  assign ctrl_table_check_valid = stage_state_q == STAGE_CHECK;

  always_comb begin
    ctrl_table_check = '0;
    ctrl_table_check.slot = stage_slot_q;
    ctrl_table_check.op = stage_job.op;
    ctrl_table_check.terms = stage_job.terms;
    ctrl_table_check.limbs = stage_job.limbs;
  end

  // Ends of the stage: a stop while waiting for a slot, a table read error or
  // stop when the table is in, the check's verdict
  always_comb begin
    stage_end = 1'b0;
    stage_walk = 1'b0;
    stage_status = STATUS_OK;
    unique case (stage_state_q)
      STAGE_SLOT: stage_end = stage_stopped;
      STAGE_DONE: begin
        stage_end = done_own && (dma_ctrl_table_done.error || stage_stopped);
        stage_status = dma_ctrl_table_done.error ? STATUS_BUS_ERROR : STATUS_OK;
      end
      STAGE_CHECKED: begin
        stage_end = checked_own;
        stage_walk = !table_ctrl_checked_error && !stage_stopped;
        stage_status = table_ctrl_checked_error ? STATUS_TABLE_ERROR : STATUS_OK;
      end
      default: ;
    endcase
  end

  assign table_queue_pop = (stage_state_q == STAGE_IDLE) && table_queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_state_q <= STAGE_IDLE;
      stage_job_q   <= '0;
      stage_slot_q  <= 1'b0;
      stage_row_q   <= '0;
      stage_left_q  <= '0;
      slot_busy_q   <= '0;
      slot_q        <= '0;
    end else begin
      unique case (stage_state_q)
        STAGE_IDLE: begin
          if (table_queue_valid) begin
            stage_job_q   <= table_queue_job;
            stage_state_q <= STAGE_SLOT;
          end
        end
        STAGE_SLOT: begin
          if (stage_stopped) begin
            stage_state_q <= STAGE_IDLE;
          end else if (stage_slot_free) begin
            stage_slot_q <= stage_free_slot;
            slot_q[stage_job_q] <= stage_free_slot;
            slot_busy_q[stage_free_slot] <= 1'b1;
            stage_row_q <= '0;
            stage_left_q <= stage_rows;
            stage_state_q <= STAGE_READ;
          end
        end
        STAGE_READ: begin
          if (table_fire) begin
            stage_row_q  <= stage_row_q + TABLE_ROW_W'(TABLE_BURST_ROWS);
            stage_left_q <= stage_left_q - TABLE_ROW_W'(TABLE_BURST_ROWS);
            if (stage_last) stage_state_q <= STAGE_DONE;
          end
        end
        STAGE_DONE: begin
          if (done_own) stage_state_q <= stage_end ? STAGE_IDLE : STAGE_CHECK;
        end
        STAGE_CHECK: stage_state_q <= STAGE_CHECKED;
        STAGE_CHECKED: begin
          if (checked_own) stage_state_q <= STAGE_IDLE;
        end
        default: stage_state_q <= STAGE_IDLE;
      endcase

      // A slot frees when its job ends in the stage or when the MAC array is done with it
      if (stage_end && (stage_state_q != STAGE_SLOT) && !stage_walk) begin
        slot_busy_q[stage_slot_q] <= 1'b0;
      end
      if (mac_ctrl_job_done_valid) slot_busy_q[slot_q[mac_ctrl_job_done_job]] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_state_q == STAGE_SLOT) stage_addr_q <= stage_job.table_addr;
    else if (table_fire) stage_addr_q <= stage_addr_q + 1'b1;
  end

  // Jobs with a good table go to the sequencer in order
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   ready_queue_ready;
  logic [JOB_COUNT_W-1:0] ready_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  apy_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_ready_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_end && stage_walk),
      .push_ready(ready_queue_ready),
      .push_data (stage_job_q),
      .pop_valid (jobs_seq_ready_valid),
      .pop_ready (seq_jobs_ready_pop),
      .pop_data  (jobs_seq_ready_job),
      .count     (ready_queue_count)
  );

  // Completions in job order
  localparam int unsigned COMPL_COUNT_W = $clog2(COMPL_DEPTH + 1);

  compl_entry_t                     compl_entry;
  logic                             compl_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [COMPL_COUNT_W-1:0] compl_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic         [     CYCLES_W-1:0] head_cycles;

  assign complete = valid_q[head_q] && finished[head_q] && compl_ready;

  // Cycles since the head job started, as the count plus the start's complement and one
  apy_csel_add #(
      .WIDTH(CYCLES_W)
  ) u_head_cycles (
      .x       (cycle_q),
      .y       (~start_q[head_q]),
      .carry_in(1'b1),
      .sum     (head_cycles)
  );

  always_comb begin
    compl_entry = '0;
    compl_entry.ring = job_q[head_q].ring;
    compl_entry.job_tag = job_q[head_q].job_tag;
    compl_entry.status = status_q[head_q];
    compl_entry.cycles = started_q[head_q] ? head_cycles : '0;
  end

  apy_fifo #(
      .WIDTH($bits(compl_entry_t)),
      .DEPTH(COMPL_DEPTH)
  ) u_compl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(complete),
      .push_ready(compl_ready),
      .push_data (compl_entry),
      .pop_valid (jobs_ring_cq_valid),
      .pop_ready (ring_jobs_cq_pop),
      .pop_data  (jobs_ring_cq_entry),
      .count     (compl_count)
  );

endmodule
