// Job control of Apiary-Mask. The ring engine fetches descriptors into a
// queue of four, and the head is checked and handed to the core, which holds
// the running job and the next one. A descriptor that fails its checks, or
// whose ring is aborting, completes once every job ahead of it has, so that
// completions keep fetch order. Ends of started jobs drive the keying policy.
module apy_msk_ctrl
  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_msk_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // registers
    input  ring_cfg_t    [RINGS-1:0]       regs_ctrl_ring_cfg,
    input  logic         [RINGS-1:0]       regs_ctrl_enable_set,
    input  logic         [RINGS-1:0]       regs_ctrl_enable_clear,
    input  logic         [RINGS-1:0]       regs_ctrl_abort,
    output ring_status_t [RINGS-1:0]       ctrl_regs_ring_status,
    output logic         [RINGS-1:0]       ctrl_regs_compl_written,
    output logic         [RINGS-1:0]       ctrl_regs_ring_error,
    input  logic         [      7:0]       regs_ctrl_reseed_interval,
    output logic         [      2:0]       ctrl_regs_mask_status,
    // DMA control port and share offsets
    output logic                           ctrl_dma_ctl_valid,
    input  logic                           dma_ctrl_ctl_ready,
    output ctl_cmd_t                       ctrl_dma_ctl,
    input  logic                           dma_ctrl_rsp_valid,
    input  ctl_rsp_t                       dma_ctrl_rsp,
    output logic         [      1:0][31:0] ctrl_dma_share_offset,
    output logic         [      1:0]       ctrl_dma_job_halt,
    // core
    output logic                           ctrl_core_job_valid,
    input  logic                           core_ctrl_job_ready,
    output job_t                           ctrl_core_job,
    output logic                           ctrl_core_job_share_misaligned,
    input  logic                           core_ctrl_end_valid,
    output logic                           ctrl_core_end_ready,
    // no key faults in this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_end_t                       core_ctrl_end,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           ctrl_core_abort_valid,
    output logic                           ctrl_core_abort_job_id,
    input  logic                           core_ctrl_key_wait,
    // mask unit
    output logic                           ctrl_mask_rekey,
    input  logic                           mask_ctrl_keyed,
    input  logic                           mask_ctrl_keying
);

  localparam int unsigned JOBS = 2;
  localparam int unsigned CQ_DEPTH = 4;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  typedef struct packed {
    logic              bad;
    logic [RING_W-1:0] ring;
    logic [LINE_W-1:0] desc;
  } desc_entry_t;

  // Descriptor queue
  logic ring_buf_push_valid;
  logic [LINE_W-1:0] ring_buf_push_desc;
  logic [RING_W-1:0] ring_buf_push_ring;
  // Only the checked fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  msk_desc_t push_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic push_bad;
  logic [DESC_COUNT_W-1:0] buf_ring_count;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic desc_push_ready;
  logic [$clog2(CQ_DEPTH+1)-1:0] cq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_entry_t push_entry;
  desc_entry_t [DESC_DEPTH-1:0] queue_q;
  logic [DESC_COUNT_W-1:0] queue_count_q;
  logic [DESC_DEPTH-1:0] queue_tail;
  logic [DESC_DEPTH-1:0] queue_load;
  logic desc_valid;
  desc_entry_t desc_head;
  logic desc_pop;
  // The ring engine's raw descriptor carries reserved fields
  /* verilator lint_off UNUSEDSIGNAL */
  msk_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic desc_bad;
  logic desc_aborted;
  logic desc_refuse;
  logic desc_hand;

  // Completion queue
  logic cq_push_valid;
  logic cq_push_ready;
  compl_entry_t cq_push_entry;
  logic cq_ring_valid;
  logic ring_cq_pop;
  compl_entry_t cq_ring_entry;
  logic [RINGS-1:0] ring_aborting;

  // Jobs in the core, by job_id
  logic [JOBS-1:0] live_q;
  logic [JOBS-1:0][RING_W-1:0] ring_q;
  logic [JOBS-1:0] abort_sent_q;
  logic [JOBS-1:0][31:0] share_offset_q;
  logic next_id_q;
  logic end_fire;
  logic [JOBS-1:0] abort_want;
  logic abort_id;

  // Keying policy
  logic [7:0] started_q;
  logic [7:0] interval;
  logic end_started;
  logic rekey_q;

  apy_dispatch_ring #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_ring (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_disp_ring_cfg     (regs_ctrl_ring_cfg),
      .regs_disp_enable_set   (regs_ctrl_enable_set),
      .regs_disp_enable_clear (regs_ctrl_enable_clear),
      .regs_disp_abort        (regs_ctrl_abort),
      .disp_regs_ring_status  (ctrl_regs_ring_status),
      .disp_regs_compl_written(ctrl_regs_compl_written),
      .disp_regs_ring_error   (ctrl_regs_ring_error),
      .disp_dma_ctl_valid     (ctrl_dma_ctl_valid),
      .dma_disp_ctl_ready     (dma_ctrl_ctl_ready),
      .disp_dma_ctl           (ctrl_dma_ctl),
      .dma_disp_rsp_valid     (dma_ctrl_rsp_valid),
      .dma_disp_rsp           (dma_ctrl_rsp),
      .ring_buf_push_valid    (ring_buf_push_valid),
      .ring_buf_push_desc     (ring_buf_push_desc),
      .ring_buf_push_ring     (ring_buf_push_ring),
      .buf_ring_count         (buf_ring_count),
      .cq_ring_valid          (cq_ring_valid),
      .ring_cq_pop            (ring_cq_pop),
      .cq_ring_entry          (cq_ring_entry),
      .ring_aborting          (ring_aborting)
  );

  // Descriptor checks, made as a descriptor enters the queue so that the
  // queue head's path to the completion queue starts at a flop
  assign push_desc = msk_desc_t'(ring_buf_push_desc);
  assign push_bad = (push_desc.log2n < 4'(MIN_LOG2N)) || (push_desc.log2n > 4'(MAX_LOG2N))
      || (push_desc.layers != push_desc.log2n) || !push_desc.q[0] || (push_desc.q < 32'd3)
      || push_desc.q[31] || (push_desc.prog_len == '0) || (push_desc.prog_len > 9'(PROG_MAX))
      || (push_desc.prog_addr[4:0] != '0) || (push_desc.seed_addr[4:0] != '0);

  // The queue shifts toward entry 0 on every pop, so its head is always the
  // same register. A FIFO's read pointer would fan out over all 516 bits of an
  // entry and leave too little of the cycle for the refusal and the
  // completion queue's write enables behind it.
  assign push_entry = '{bad: push_bad, ring: ring_buf_push_ring, desc: ring_buf_push_desc};

  always_comb begin
    for (int unsigned i = 0; i < DESC_DEPTH; i++) begin
      queue_tail[i] = ring_buf_push_valid && (queue_count_q == DESC_COUNT_W'(desc_pop ? i + 1 : i));
      queue_load[i] = queue_tail[i] || (desc_pop && (i < DESC_DEPTH - 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (ring_buf_push_valid != desc_pop) begin
      queue_count_q <= ring_buf_push_valid ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
    end
  end

  for (genvar i = 0; i < DESC_DEPTH; i++) begin : g_entry
    desc_entry_t next_entry;

    if (i == DESC_DEPTH - 1) begin : g_last
      assign next_entry = push_entry;
    end else begin : g_inner
      // Take the pushed descriptor wherever the tail may land, with or without
      // a pop. An entry past the new tail may take it too, which is harmless
      // and keeps the pop out of the 516-bit select.
      logic take_push;

      assign take_push = (queue_count_q == DESC_COUNT_W'(i))
          || (queue_count_q == DESC_COUNT_W'(i + 1));
      assign next_entry = take_push ? push_entry : queue_q[i+1];
    end

    always_ff @(posedge clk) begin
      if (queue_load[i]) queue_q[i] <= next_entry;
    end
  end

  assign buf_ring_count = queue_count_q;
  assign desc_push_ready = (queue_count_q != DESC_COUNT_W'(DESC_DEPTH));

  // Queue head
  assign desc_valid = (queue_count_q != '0);
  assign desc_head = queue_q[0];
  assign desc = msk_desc_t'(desc_head.desc);
  assign desc_bad = desc_head.bad;
  assign desc_aborted = ring_aborting[desc_head.ring];

  // A refused descriptor completes only behind every job ahead of it. An
  // invalid one completes DESC_ERROR also when its ring is aborting.
  assign desc_refuse = desc_valid && (desc_bad || desc_aborted) && (live_q == '0) && cq_push_ready;
  assign desc_hand = ctrl_core_job_valid && core_ctrl_job_ready;
  assign desc_pop = desc_refuse || desc_hand;

  assign ctrl_core_job_valid = desc_valid && !desc_bad && !desc_aborted;

  always_comb begin
    ctrl_core_job           = '0;
    ctrl_core_job.job_tag   = desc.job_tag;
    ctrl_core_job.log2n     = desc.log2n;
    ctrl_core_job.layers    = desc.layers;
    ctrl_core_job.prog_len  = desc.prog_len;
    ctrl_core_job.prog_addr = desc.prog_addr;
    ctrl_core_job.q         = desc.q;
    ctrl_core_job.qinv      = desc.qinv;
    ctrl_core_job.scale     = desc.scale;
    ctrl_core_job.seed_addr = desc.seed_addr;
    ctrl_core_job.buf_addr  = {desc.buf2_addr, desc.buf1_addr, desc.buf0_addr};
    ctrl_core_job.ring      = desc_head.ring;
    ctrl_core_job.job_id    = next_id_q;
  end

  assign ctrl_core_job_share_misaligned = (desc.share_offset[4:0] != '0);

  // Jobs in the core
  assign end_fire = core_ctrl_end_valid && ctrl_core_end_ready;

  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      abort_want[j] = live_q[j] && !abort_sent_q[j] && ring_aborting[ring_q[j]];
    end
  end

  assign abort_id = !abort_want[0];

  // The DMA stops a job's new bursts and write strobes as soon as its ring
  // aborts, because the abort reaches the DMA through the core only some
  // cycles after the register write has been answered
  always_comb begin
    for (int unsigned j = 0; j < JOBS; j++) begin
      ctrl_dma_job_halt[j] = live_q[j] && ring_aborting[ring_q[j]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q                 <= '0;
      ring_q                 <= '0;
      abort_sent_q           <= '0;
      next_id_q              <= 1'b0;
      ctrl_core_abort_valid  <= 1'b0;
      ctrl_core_abort_job_id <= 1'b0;
    end else begin
      ctrl_core_abort_valid  <= |abort_want;
      ctrl_core_abort_job_id <= abort_id;
      if (|abort_want) abort_sent_q[abort_id] <= 1'b1;
      if (end_fire) live_q[core_ctrl_end.job_id] <= 1'b0;
      if (desc_hand) begin
        live_q[next_id_q]       <= 1'b1;
        ring_q[next_id_q]       <= desc_head.ring;
        abort_sent_q[next_id_q] <= 1'b0;
        next_id_q               <= !next_id_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_hand) share_offset_q[next_id_q] <= desc.share_offset;
  end

  assign ctrl_dma_share_offset = share_offset_q;

  // Completions in fetch order
  assign ctrl_core_end_ready = cq_push_ready;
  assign cq_push_valid = end_fire || desc_refuse;

  always_comb begin
    cq_push_entry = '0;
    if (core_ctrl_end_valid) begin
      cq_push_entry.ring        = core_ctrl_end.ring;
      cq_push_entry.job_tag     = core_ctrl_end.job_tag;
      cq_push_entry.status      = core_ctrl_end.status;
      cq_push_entry.instr_index = core_ctrl_end.instr_index;
      cq_push_entry.cycles      = core_ctrl_end.cycles;
    end else begin
      cq_push_entry.ring    = desc_head.ring;
      cq_push_entry.job_tag = desc.job_tag;
      cq_push_entry.status  = desc_bad ? STATUS_DESC_ERROR : STATUS_ABORTED;
    end
  end

  apy_fifo #(
      .WIDTH($bits(compl_entry_t)),
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cq_push_valid),
      .push_ready(cq_push_ready),
      .push_data (cq_push_entry),
      .pop_valid (cq_ring_valid),
      .pop_ready (ring_cq_pop),
      .pop_data  (cq_ring_entry),
      .count     (cq_count)
  );

  // Keying policy. A job that issued nothing reports zero cycles and neither
  // counts nor drops the keys.
  assign interval = (regs_ctrl_reseed_interval == '0) ? 8'd1 : regs_ctrl_reseed_interval;
  assign end_started = end_fire && (core_ctrl_end.cycles != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      rekey_q   <= 1'b0;
    end else begin
      rekey_q <= 1'b0;
      if (end_started) begin
        if ((core_ctrl_end.status != STATUS_OK) || ({1'b0, started_q} + 9'd1 >= {1'b0, interval}))
        begin
          rekey_q   <= 1'b1;
          started_q <= '0;
        end else begin
          started_q <= started_q + 1'b1;
        end
      end
    end
  end

  assign ctrl_mask_rekey = rekey_q;
  always_comb begin
    ctrl_regs_mask_status = '0;
    ctrl_regs_mask_status[STATUS_KEYED_BIT] = mask_ctrl_keyed;
    ctrl_regs_mask_status[STATUS_KEY_WAIT_BIT] = core_ctrl_key_wait;
    ctrl_regs_mask_status[STATUS_KEYING_BIT] = mask_ctrl_keying;
  end

endmodule
