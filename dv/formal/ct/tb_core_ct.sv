// Constant-time miter in simulation: two copies of a core and a key bank run the same jobs and
// requests with their own random secrets, and the checker compares their public outputs
module tb_core_ct;

  import apy_pkg::*;

  localparam int unsigned COPIES = 2;
  localparam int unsigned LANES = 2;
  localparam int unsigned CYCLES = 6000;
  localparam int unsigned JOBS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Public stimulus
  logic                            job_valid;
  job_t                            job;
  logic                            end_ready;
  logic                            cmd_ready;
  logic                            seed_ready;
  logic                            abort_done;
  flit_hdr_t                       tgt_hdr;
  logic        [     255:0]        tgt_public_data;
  logic                            tgt_valid;
  logic                            req_credit;
  logic                            rsp_credit;
  flit_hdr_t                       bank_hdr;
  logic                            bank_valid;
  logic                            bank_rsp_credit;
  logic                            release_start;
  logic        [ CTX_W-1:0]        release_ctx;

  // Secrets, one per copy
  logic        [       1:0][255:0] tgt_secret_data;
  logic        [       1:0][255:0] bank_secret_data;

  // Outputs
  logic        [COPIES-1:0]        core_disp_job_ready;
  logic        [COPIES-1:0]        core_disp_end_valid;
  job_end_t    [COPIES-1:0]        core_disp_end;
  core_state_t [COPIES-1:0]        core_disp_state;
  logic        [COPIES-1:0]        core_dma_cmd_valid;
  dma_cmd_t    [COPIES-1:0]        core_dma_cmd;
  logic        [COPIES-1:0]        core_dma_seed_valid;
  dma_cmd_t    [COPIES-1:0]        core_dma_seed;
  logic        [COPIES-1:0]        core_dma_land_credit;
  logic        [COPIES-1:0]        core_dma_abort_valid;
  logic        [COPIES-1:0]        core_dma_abort_job_id;
  flit_t       [COPIES-1:0]        core_noc_req_flit;
  logic        [COPIES-1:0]        core_noc_req_valid;
  logic        [COPIES-1:0]        core_noc_rsp_credit;
  logic        [COPIES-1:0]        core_noc_tgt_req_credit;
  flit_t       [COPIES-1:0]        core_noc_tgt_rsp_flit;
  logic        [COPIES-1:0]        core_noc_tgt_rsp_valid;
  logic        [COPIES-1:0]        bank_noc_req_credit;
  flit_t       [COPIES-1:0]        bank_noc_rsp_flit;
  logic        [COPIES-1:0]        bank_noc_rsp_valid;
  logic        [COPIES-1:0]        bank_key_release_busy;
  logic        [COPIES-1:0]        bank_key_reset_busy;

  apy_core_ct_pair #(
      .LANES(LANES)
  ) u_pair (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .disp_core_job_valid         (job_valid),
      .disp_core_job               (job),
      .disp_core_end_ready         (end_ready),
      .disp_core_abort_valid       (1'b0),
      .disp_core_abort_job_id      (1'b0),
      .dma_core_cmd_ready          (cmd_ready),
      .dma_core_seed_ready         (seed_ready),
      .dma_core_abort_done         (abort_done),
      .dma_core_bus_error          ('0),
      .noc_core_req_credit         (req_credit),
      .noc_core_rsp_hdr            ('0),
      .noc_core_rsp_valid          (1'b0),
      .noc_core_tgt_req_hdr        (tgt_hdr),
      .noc_core_tgt_req_public_data(tgt_public_data),
      .noc_core_tgt_req_valid      (tgt_valid),
      .noc_core_tgt_rsp_credit     (rsp_credit),
      .noc_core_rsp_data           ('0),
      .noc_core_tgt_req_secret_data(tgt_secret_data),
      .noc_bank_req_hdr            (bank_hdr),
      .noc_bank_req_valid          (bank_valid),
      .noc_bank_rsp_credit         (bank_rsp_credit),
      .key_bank_release_start      (release_start),
      .key_bank_release_ctx        (release_ctx),
      .noc_bank_req_data           (bank_secret_data),
      .core_disp_job_ready         (core_disp_job_ready),
      .core_disp_end_valid         (core_disp_end_valid),
      .core_disp_end               (core_disp_end),
      .core_disp_state             (core_disp_state),
      .core_dma_cmd_valid          (core_dma_cmd_valid),
      .core_dma_cmd                (core_dma_cmd),
      .core_dma_seed_valid         (core_dma_seed_valid),
      .core_dma_seed               (core_dma_seed),
      .core_dma_land_credit        (core_dma_land_credit),
      .core_dma_abort_valid        (core_dma_abort_valid),
      .core_dma_abort_job_id       (core_dma_abort_job_id),
      .core_noc_req_flit           (core_noc_req_flit),
      .core_noc_req_valid          (core_noc_req_valid),
      .core_noc_rsp_credit         (core_noc_rsp_credit),
      .core_noc_tgt_req_credit     (core_noc_tgt_req_credit),
      .core_noc_tgt_rsp_flit       (core_noc_tgt_rsp_flit),
      .core_noc_tgt_rsp_valid      (core_noc_tgt_rsp_valid),
      .bank_noc_req_credit         (bank_noc_req_credit),
      .bank_noc_rsp_flit           (bank_noc_rsp_flit),
      .bank_noc_rsp_valid          (bank_noc_rsp_valid),
      .bank_key_release_busy       (bank_key_release_busy),
      .bank_key_reset_busy         (bank_key_reset_busy)
  );

  apy_core_ct_sva u_ct_sva (.*);

  // One program of four instructions: two loads, a pointwise product and a transform
  function automatic logic [255:0] program_beat();
    instr_t [3:0] words;
    words = '0;
    words[0].opcode = OP_HLOAD;
    words[0].slot_d = 2'd0;
    words[0].buffer = 2'd0;
    words[1].opcode = OP_HLOAD;
    words[1].slot_d = 2'd1;
    words[1].buffer = 2'd1;
    words[2].opcode = OP_PMUL;
    words[2].slot_d = 2'd2;
    words[2].slot_a = 2'd0;
    words[2].slot_b = 2'd1;
    words[3].opcode = OP_NTT;
    words[3].slot_d = 2'd2;
    words[3].slot_a = 2'd2;
    return words;
  endfunction

  // DMA: every accepted command lands its beats at the target port, then its notice
  dma_cmd_t pending[$];
  dma_cmd_t current;
  logic current_valid;
  int unsigned current_beat;
  int unsigned landing_credits;
  int unsigned bank_credits;
  int unsigned bank_rsp_held;
  logic bank_second;
  flit_hdr_t bank_second_hdr;
  int unsigned jobs_started;
  int unsigned jobs_ended;
  logic next_job_id;

  always @(posedge clk) begin
    if (rst_n) begin
      if (core_dma_cmd_valid[0] && cmd_ready) pending.push_back(core_dma_cmd[0]);
      if (core_dma_seed_valid[0] && seed_ready) pending.push_back(core_dma_seed[0]);
      if (core_disp_end_valid[0] && end_ready) jobs_ended++;
      if (job_valid && core_disp_job_ready[0]) begin
        jobs_started++;
        next_job_id = !next_job_id;
      end
    end
  end

  task automatic drive_cycle();
    tgt_valid = 1'b0;
    tgt_hdr = '0;
    tgt_public_data = '0;
    if (core_dma_land_credit[0]) landing_credits++;
    if (!current_valid && (pending.size() != 0)) begin
      current = pending.pop_front();
      current_valid = 1'b1;
      current_beat = 0;
    end
    if (current_valid && (landing_credits != 0) && ($urandom_range(3) != 0)) begin
      tgt_valid = 1'b1;
      landing_credits--;
      tgt_hdr.src = dma_node();
      tgt_hdr.dst = core_node(4'd0);
      tgt_hdr.job_id = current.job_id;
      tgt_hdr.tag = current.tag;
      tgt_hdr.ctx = current.ctx;
      tgt_hdr.last = 1'b1;
      if ((current.op inside {DMA_PROG, DMA_SEED, DMA_HLOAD}) && (current_beat < current.beats)) begin
        tgt_hdr.addr = current.local_addr + 16'(current_beat);
        case (current.op)
          DMA_PROG: begin
            tgt_hdr.ftype   = FLIT_PROG_WR;
            tgt_public_data = program_beat();
          end
          DMA_SEED: tgt_hdr.ftype = FLIT_SEED_WR;
          default:  tgt_hdr.ftype = FLIT_SPAD_WR;
        endcase
        current_beat++;
      end else begin
        tgt_hdr.ftype = FLIT_NOTICE;
        current_valid = 1'b0;
      end
    end
    for (int c = 0; c < COPIES; c++) begin
      for (int w = 0; w < 8; w++) begin
        tgt_secret_data[c][32*w+:32]  = $urandom_range(7680);
        bank_secret_data[c][32*w+:32] = $urandom();
      end
    end

    // Key bank requests, the two flits of a write back to back
    if (bank_noc_req_credit[0]) bank_credits++;
    if (bank_noc_rsp_valid[0]) bank_rsp_held++;
    bank_rsp_credit = (bank_rsp_held != 0) && ($urandom_range(1) != 0);
    if (bank_rsp_credit) bank_rsp_held--;
    bank_valid = 1'b0;
    if (bank_second) begin
      bank_valid = 1'b1;
      bank_hdr = bank_second_hdr;
      bank_hdr.last = 1'b1;
      bank_second = 1'b0;
      bank_credits--;
    end else if ((bank_credits >= 2) && ($urandom_range(3) == 0)) begin
      bank_valid = 1'b1;
      bank_hdr = '0;
      bank_hdr.src = core_node(4'($urandom_range(1)));
      bank_hdr.dst = bank_node(4'd0);
      bank_hdr.ctx = 8'($urandom_range(3));
      bank_hdr.addr = 16'($urandom_range(7)) << 4;
      bank_hdr.ftype = ($urandom_range(1) != 0) ? FLIT_KEY_WR : FLIT_KEY_RD;
      bank_hdr.last = (bank_hdr.ftype == FLIT_KEY_RD);
      bank_second = !bank_hdr.last;
      bank_second_hdr = bank_hdr;
      bank_credits--;
    end
    release_start = ($urandom_range(499) == 0);
    release_ctx = 8'($urandom_range(3));

    // Dispatcher and handshakes
    cmd_ready = ($urandom_range(1) != 0);
    seed_ready = ($urandom_range(1) != 0);
    end_ready = ($urandom_range(1) != 0);
    req_credit = core_noc_req_valid[0];
    rsp_credit = core_noc_tgt_rsp_valid[0];
    abort_done = 1'b0;
    job_valid = (jobs_started < JOBS) && (jobs_started == jobs_ended) && ($urandom_range(7) == 0);
    job = '0;
    job.job_tag = 32'(jobs_started);
    job.log2n = 4'd6;
    job.layers = 4'd6;
    job.prog_len = 9'd4;
    job.prog_addr = 64'h1000;
    job.q = 32'd7681;
    job.qinv = 32'd7679;
    job.scale = 32'd1;
    job.seed_addr = 64'h2000;
    job.buf_addr[0] = 64'h10000;
    job.buf_addr[1] = 64'h20000;
    job.buf_addr[2] = 64'h30000;
    job.ctx = 8'd1;
    job.job_id = next_job_id;
  endtask

  initial begin
    pending.delete();
    current_valid = 1'b0;
    landing_credits = LANDING_CREDITS;
    bank_credits = BANK_RX_DEPTH;
    bank_rsp_held = 0;
    bank_second = 1'b0;
    jobs_started = 0;
    jobs_ended = 0;
    next_job_id = 1'b0;
    drive_cycle();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive_cycle();
    end
    if (jobs_ended == 0) $error("tb_core_ct: no job finished");
    else $display("tb_core_ct PASS: %0d jobs, %0d cycles", jobs_ended, CYCLES);
    $finish;
  end

endmodule
