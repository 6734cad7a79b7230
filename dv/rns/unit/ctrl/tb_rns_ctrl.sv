// Smoke testbench of the RNS control unit: one ring of BCONV, KSIP, LINCOMB and
// invalid jobs against behavioral DMA, table store and MAC array, with every
// read and write address checked against loops written out here
module tb_rns_ctrl;

  import apy_pkg::*;
  import apy_host_pkg::*;
  import apy_rns_pkg::*;

  localparam int unsigned JOB_COUNT = 6;
  localparam int unsigned TIMEOUT = 20000;
  localparam logic [63:0] SQ_BASE = 64'h0001_0000;
  localparam logic [63:0] CQ_BASE = 64'h0002_0000;

  typedef logic [63:0] addr_t;

  // Scenarios: 0 plain run, 1 data error on job 1 and table error on job 2, 2 ring abort
  int unsigned scenario;
  logic clk;
  logic rst_n;
  int unsigned errors;
  longint cycle = 0;

  // Unit ports
  ring_cfg_t [RINGS-1:0] regs_ctrl_ring_cfg;
  logic [RINGS-1:0] regs_ctrl_enable_set;
  logic [RINGS-1:0] regs_ctrl_enable_clear;
  logic [RINGS-1:0] regs_ctrl_abort;
  ring_status_t [RINGS-1:0] ctrl_regs_ring_status;
  logic [RINGS-1:0] ctrl_regs_compl_written;
  logic [RINGS-1:0] ctrl_regs_ring_error;
  logic ctrl_dma_ctl_valid;
  logic dma_ctrl_ctl_ready;
  ctl_cmd_t ctrl_dma_ctl;
  logic dma_ctrl_rsp_valid;
  ctl_rsp_t dma_ctrl_rsp;
  logic ctrl_dma_table_valid;
  logic dma_ctrl_table_ready;
  rns_table_req_t ctrl_dma_table;
  logic ctrl_dma_read_valid;
  logic dma_ctrl_read_ready;
  rns_read_req_t ctrl_dma_read;
  logic ctrl_dma_write_valid;
  logic dma_ctrl_write_ready;
  rns_write_req_t ctrl_dma_write;
  logic [JOBS-1:0] ctrl_dma_stop;
  logic dma_ctrl_table_done_valid;
  rns_job_event_t dma_ctrl_table_done;
  logic dma_ctrl_data_error_valid;
  rns_job_event_t dma_ctrl_data_error;
  logic dma_ctrl_writes_done_valid;
  rns_job_event_t dma_ctrl_writes_done;
  logic dma_ctrl_unit_answered;
  logic ctrl_table_check_valid;
  rns_table_check_t ctrl_table_check;
  logic table_ctrl_checked_valid;
  logic table_ctrl_checked_slot;
  logic table_ctrl_checked_error;
  logic ctrl_mac_op_valid;
  logic mac_ctrl_op_ready;
  rns_op_t ctrl_mac_op;
  logic mac_ctrl_job_done_valid;
  logic [JOB_W-1:0] mac_ctrl_job_done_job;
  logic [TERMS_W-1:0] mac_ctrl_tiles_freed;
  logic mac_ctrl_key_freed;

  apy_rns_ctrl dut (.*);

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Jobs of the ring and the addresses each must read and write, in order
  rns_desc_t descs[JOB_COUNT];
  logic [7:0] expected_status[JOB_COUNT];
  addr_t expected_reads[$];
  addr_t expected_writes[$];
  logic expected_read_last[$];
  int unsigned expected_write_unit[$];
  int unsigned units_expected;
  int unsigned expected_ops;

  function automatic rns_desc_t make_desc(int unsigned tag, rns_op_e op, int unsigned tiles,
                                          int unsigned terms, int unsigned limbs,
                                          int unsigned seed);
    rns_desc_t desc;
    desc = '0;
    desc.job_tag = 32'h100 + tag;
    desc.control.op = op;
    desc.control.tiles = 11'(tiles);
    desc.control.terms = 6'(terms);
    desc.control.limbs = 7'(limbs);
    desc.control.fence = tag[0];
    desc.table_addr = 64'h0010_0000 + 64'(seed) * 64'h1000;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      desc.group[group].base = 64'h0100_0000_0000 * (group + 1) + 64'(seed) * 64'h10_0000;
      desc.group[group].limb_stride = 32'h0000_4000 + 32'(group) * 32'h100;
      desc.group[group].poly_stride = 32'h0010_0000 + 32'(group) * 32'h1_0000;
    end
    return desc;
  endfunction

  function automatic void expect_job(rns_desc_t desc);
    int unsigned tiles = desc.control.tiles;
    int unsigned terms = desc.control.terms;
    int unsigned limbs = desc.control.limbs;
    addr_t base0 = desc.group[0].base;
    addr_t base1 = desc.group[1].base;
    addr_t base2 = desc.group[2].base;
    addr_t limb0 = 64'(desc.group[0].limb_stride);
    addr_t limb1 = 64'(desc.group[1].limb_stride);
    addr_t limb2 = 64'(desc.group[2].limb_stride);
    addr_t poly0 = 64'(desc.group[0].poly_stride);
    addr_t poly1 = 64'(desc.group[1].poly_stride);
    addr_t poly2 = 64'(desc.group[2].poly_stride);
    unique case (desc.control.op)
      OP_BCONV: begin
        for (int unsigned t = 0; t < tiles; t++) begin
          units_expected++;
          for (int unsigned i = 0; i < terms; i++) begin
            expected_reads.push_back(base0 + i * limb0 + 256 * t);
            expected_read_last.push_back(i == terms - 1);
          end
          for (int unsigned j = 0; j < limbs; j++) begin
            expected_writes.push_back(base2 + j * limb2 + 256 * t);
            expected_write_unit.push_back(units_expected);
          end
        end
        expected_ops += tiles * (terms + limbs) + 1;
      end
      OP_KSIP: begin
        for (int unsigned m = 0; m < limbs; m++) begin
          for (int unsigned t = 0; t < tiles; t++) begin
            units_expected++;
            for (int unsigned j = 0; j < terms; j++) begin
              expected_reads.push_back(base0 + j * poly0 + m * limb0 + 256 * t);
              expected_read_last.push_back(1'b0);
            end
            for (int unsigned c = 0; c < 2; c++) begin
              for (int unsigned j = 0; j < terms; j++) begin
                expected_reads.push_back(base1 + (2 * j + c) * poly1 + m * limb1 + 256 * t);
                expected_read_last.push_back((c == 1) && (j == terms - 1));
              end
            end
            expected_writes.push_back(base2 + m * limb2 + 256 * t);
            expected_writes.push_back(base2 + poly2 + m * limb2 + 256 * t);
            expected_write_unit.push_back(units_expected);
            expected_write_unit.push_back(units_expected);
          end
        end
        expected_ops += limbs * tiles * 2 + 1;
      end
      default: begin
        for (int unsigned m = 0; m < limbs; m++) begin
          for (int unsigned t = 0; t < tiles; t++) begin
            units_expected++;
            for (int unsigned j = 0; j < terms; j++) begin
              expected_reads.push_back(base0 + j * poly0 + m * limb0 + 256 * t);
              expected_read_last.push_back(j == terms - 1);
            end
            expected_writes.push_back(base2 + m * limb2 + 256 * t);
            expected_write_unit.push_back(units_expected);
          end
        end
        expected_ops += limbs * tiles + 1;
      end
    endcase
  endfunction

  // Descriptor reads and completion writes, answered in order after a delay
  typedef struct {
    ctl_cmd_t cmd;
    longint   due;
  } ctl_pending_t;

  ctl_pending_t ctl_queue[$];
  compl_t completions[$];
  logic ctl_second_q;

  assign dma_ctrl_ctl_ready = 1'b1;

  always @(posedge clk) begin
    dma_ctrl_rsp_valid <= 1'b0;
    if (ctrl_dma_ctl_valid) ctl_queue.push_back('{cmd: ctrl_dma_ctl, due: cycle + 6});
    if (ctl_second_q) begin
      automatic int unsigned index = int'((ctl_queue[0].cmd.host_addr - SQ_BASE) / 64);
      dma_ctrl_rsp_valid <= 1'b1;
      dma_ctrl_rsp <= '{
          tag: ctl_queue[0].cmd.tag,
          error: 1'b0,
          last: 1'b1,
          data: descs[index][511:256]
      };
      ctl_queue.pop_front();
      ctl_second_q <= 1'b0;
    end else if ((ctl_queue.size() != 0) && (ctl_queue[0].due <= cycle)) begin
      if (ctl_queue[0].cmd.write) begin
        dma_ctrl_rsp_valid <= 1'b1;
        dma_ctrl_rsp <= '{tag: ctl_queue[0].cmd.tag, error: 1'b0, last: 1'b1, data: '0};
        completions.push_back(compl_t'(ctl_queue[0].cmd.data));
        ctl_queue.pop_front();
      end else begin
        automatic int unsigned index = int'((ctl_queue[0].cmd.host_addr - SQ_BASE) / 64);
        dma_ctrl_rsp_valid <= 1'b1;
        dma_ctrl_rsp <= '{
            tag: ctl_queue[0].cmd.tag,
            error: 1'b0,
            last: 1'b0,
            data: descs[index][255:0]
        };
        ctl_second_q <= 1'b1;
      end
    end
  end

  // Table reads, table done and the check
  longint table_done_due;
  logic [JOB_W-1:0] table_done_job;
  longint check_due;
  logic check_slot;
  logic check_error;

  assign dma_ctrl_table_ready = cycle[0];

  always @(posedge clk) begin
    dma_ctrl_table_done_valid <= 1'b0;
    table_ctrl_checked_valid  <= 1'b0;
    if (ctrl_dma_table_valid && dma_ctrl_table_ready && ctrl_dma_table.last) begin
      table_done_due <= cycle + 12;
      table_done_job <= ctrl_dma_table.job;
    end
    if (table_done_due == cycle) begin
      dma_ctrl_table_done_valid <= 1'b1;
      dma_ctrl_table_done <= '{job: table_done_job, error: 1'b0};
    end
    if (ctrl_table_check_valid) begin
      check_due   <= cycle + 20;
      check_slot  <= ctrl_table_check.slot;
      check_error <= (scenario == 1) && (ctrl_table_check.op == OP_LINCOMB);
    end
    if (check_due == cycle) begin
      table_ctrl_checked_valid <= 1'b1;
      table_ctrl_checked_slot  <= check_slot;
      table_ctrl_checked_error <= check_error;
    end
  end

  // Reads: addresses in order, tiles and keys counted for the MAC model
  int unsigned tiles_read;
  int unsigned keys_read;
  int unsigned reads_seen;

  always @(posedge clk) dma_ctrl_read_ready <= ($urandom_range(3) != 0);

  always @(posedge clk) begin
    dma_ctrl_data_error_valid <= 1'b0;
    if (ctrl_dma_read_valid && dma_ctrl_read_ready && (scenario == 1) && (reads_seen == 30)) begin
      dma_ctrl_data_error_valid <= 1'b1;
      dma_ctrl_data_error <= '{job: ctrl_dma_read.job, error: 1'b1};
    end
    if (ctrl_dma_read_valid && dma_ctrl_read_ready) begin
      automatic addr_t addr = {ctrl_dma_read.host_addr, 8'h00};
      if (scenario != 0) begin
      end else if (expected_reads.size() == 0) begin
        $error("read %h not expected", addr);
        errors++;
      end else begin
        if ((addr != expected_reads[0]) || (ctrl_dma_read.unit_last != expected_read_last[0]))
        begin
          $error("read %0d at %h last %0d, expected %h last %0d", reads_seen, addr,
                 ctrl_dma_read.unit_last, expected_reads[0], expected_read_last[0]);
          errors++;
        end
        void'(expected_reads.pop_front());
        void'(expected_read_last.pop_front());
      end
      reads_seen++;
      if (ctrl_dma_read.dest == READ_KEY) keys_read++;
      else tiles_read++;
    end
  end

  // Units answered in order, a long and varying time after their last read, so
  // that the MAC model below, which takes operations at read time, finishes a
  // unit's outputs well before its reads are answered
  longint answer_due[$];
  longint answer_last;
  int unsigned units_answered;

  always @(posedge clk) begin
    dma_ctrl_unit_answered <= 1'b0;
    if (!rst_n) begin
      answer_last = 0;
      units_answered = 0;
    end else begin
      if (ctrl_dma_read_valid && dma_ctrl_read_ready && ctrl_dma_read.unit_last) begin
        automatic longint due = cycle + 60 + $urandom_range(80);
        answer_last = (due > answer_last) ? due : answer_last + 1;
        answer_due.push_back(answer_last);
      end
      if ((answer_due.size() != 0) && (answer_due[0] <= cycle)) begin
        void'(answer_due.pop_front());
        dma_ctrl_unit_answered <= 1'b1;
        units_answered++;
      end
    end
  end

  // MAC array: an operation is taken once its tiles and keys were read, frees
  // its blocks and keys a few cycles later, and an end marker reports the job
  int unsigned tiles_released;
  int unsigned keys_consumed;
  int unsigned ops_seen;
  int unsigned release_pending[$];
  int unsigned key_frees_owed;
  logic [JOB_W-1:0] done_queue[$];

  always_comb begin
    mac_ctrl_op_ready = 1'b0;
    if (ctrl_mac_op_valid && cycle[1]) begin
      if (ctrl_mac_op.end_marker) mac_ctrl_op_ready = 1'b1;
      else if (ctrl_mac_op.b_source == B_KEY) begin
        mac_ctrl_op_ready = keys_read >= keys_consumed + int'(ctrl_mac_op.terms);
      end else begin
        mac_ctrl_op_ready = tiles_read >= tiles_released + int'(ctrl_mac_op.terms);
      end
    end
  end

  always @(posedge clk) begin
    mac_ctrl_tiles_freed <= '0;
    mac_ctrl_key_freed <= 1'b0;
    mac_ctrl_job_done_valid <= 1'b0;
    if (ctrl_mac_op_valid && mac_ctrl_op_ready) begin
      ops_seen++;
      if (ctrl_mac_op.end_marker) done_queue.push_back(ctrl_mac_op.job);
      else begin
        if (ctrl_mac_op.b_source == B_KEY) begin
          keys_consumed += ctrl_mac_op.terms;
          key_frees_owed += ctrl_mac_op.terms;
        end
        if (ctrl_mac_op.release_blocks) begin
          release_pending.push_back(ctrl_mac_op.terms);
          tiles_released += ctrl_mac_op.terms;
        end
      end
    end else if (release_pending.size() != 0) begin
      mac_ctrl_tiles_freed <= TERMS_W'(release_pending.pop_front());
    end else if (done_queue.size() != 0) begin
      mac_ctrl_job_done_valid <= 1'b1;
      mac_ctrl_job_done_job   <= done_queue.pop_front();
    end
    if (key_frees_owed != 0) begin
      mac_ctrl_key_freed <= 1'b1;
      key_frees_owed--;
    end
  end

  // Writes: addresses in order, and writes done a few cycles after each marker
  int unsigned writes_seen;
  logic [JOB_W-1:0] writes_done_queue[$];

  always @(posedge clk) dma_ctrl_write_ready <= ($urandom_range(2) != 0);

  always @(posedge clk) begin
    dma_ctrl_writes_done_valid <= 1'b0;
    if (ctrl_dma_write_valid && dma_ctrl_write_ready) begin
      if (ctrl_dma_write.end_marker) writes_done_queue.push_back(ctrl_dma_write.job);
      else begin
        automatic addr_t addr = {ctrl_dma_write.host_addr, 8'h00};
        if ((scenario == 0) && ((expected_writes.size() == 0) || (addr != expected_writes[0]))) begin
          $error("write %0d at %h not expected", writes_seen, addr);
          errors++;
        end
        if ((scenario == 0) && (expected_write_unit.size() != 0) &&
            (units_answered < expected_write_unit[0])) begin
          $error("write %0d of unit %0d with %0d units answered", writes_seen,
                 expected_write_unit[0], units_answered);
          errors++;
        end
        if (expected_writes.size() != 0) void'(expected_writes.pop_front());
        if (expected_write_unit.size() != 0) void'(expected_write_unit.pop_front());
        writes_seen++;
      end
    end else if (writes_done_queue.size() != 0) begin
      dma_ctrl_writes_done_valid <= 1'b1;
      dma_ctrl_writes_done <= '{job: writes_done_queue.pop_front(), error: 1'b0};
    end
  end


  // Sequence
  initial begin
    errors = 0;
    if (!$value$plusargs("scenario=%d", scenario)) scenario = 0;
    expected_ops = 0;
    units_expected = 0;
    rst_n = 1'b0;
    ctl_second_q = 1'b0;
    table_done_due = -1;
    check_due = -1;
    regs_ctrl_ring_cfg = '0;
    regs_ctrl_enable_set = '0;
    regs_ctrl_enable_clear = '0;
    regs_ctrl_abort = '0;

    descs[0] = make_desc(0, OP_BCONV, 4, 3, 5, 0);
    descs[1] = make_desc(1, OP_KSIP, 2, 3, 2, 1);
    descs[2] = make_desc(2, OP_LINCOMB, 3, 2, 2, 2);
    descs[3] = make_desc(3, OP_BCONV, 2, 9, 3, 3);
    descs[3].control.op = 4'd7;
    descs[4] = make_desc(4, OP_BCONV, 1, 1, 1, 4);
    descs[5] = make_desc(5, OP_KSIP, 3, 16, 1, 5);
    for (int unsigned job = 0; job < JOB_COUNT; job++) begin
      expected_status[job] = STATUS_OK;
      if (job == 3) expected_status[job] = STATUS_DESC_ERROR;
      else expect_job(descs[job]);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    regs_ctrl_ring_cfg[0].sq_base <= SQ_BASE[63:6];
    regs_ctrl_ring_cfg[0].cq_base <= CQ_BASE[63:5];
    regs_ctrl_ring_cfg[0].size <= 4'd4;
    @(posedge clk);
    regs_ctrl_enable_set[0] <= 1'b1;
    @(posedge clk);
    regs_ctrl_enable_set[0] <= 1'b0;
    regs_ctrl_ring_cfg[0].sq_tail <= 16'(JOB_COUNT);
    regs_ctrl_ring_cfg[0].cq_head <= '0;

    if (scenario == 1) begin
      expected_status[1] = STATUS_BUS_ERROR;
      expected_status[2] = STATUS_TABLE_ERROR;
    end
    if (scenario == 2) begin
      while (cycle < 150) @(posedge clk);
      regs_ctrl_abort[0] <= 1'b1;
      @(posedge clk);
      regs_ctrl_abort[0] <= 1'b0;
      @(posedge clk);
      while (ctrl_regs_ring_status[0].aborting && (cycle < TIMEOUT)) @(posedge clk);
      if (ctrl_regs_ring_status[0].aborting) begin
        $error("ring still aborting after %0d cycles", cycle);
        errors++;
      end
      for (int unsigned job = 0; job < JOB_COUNT; job++) begin
        expected_status[job] = (job < completions.size() && (completions[job].status == STATUS_OK)) ?
            STATUS_OK : (job == 3) ? STATUS_DESC_ERROR : STATUS_ABORTED;
      end
    end else begin
      while ((completions.size() < JOB_COUNT) && (cycle < TIMEOUT)) @(posedge clk);
    end
    repeat (20) @(posedge clk);

    if ((scenario != 2) && (completions.size() != JOB_COUNT)) begin
      $error("%0d of %0d completions after %0d cycles", completions.size(), JOB_COUNT, cycle);
      errors++;
    end
    for (int unsigned job = 0; job < completions.size(); job++) begin
      if ((completions[job].job_tag != descs[job].job_tag) ||
          (completions[job].status != expected_status[job])) begin
        $error("completion %0d: tag %h status %0d, expected tag %h status %0d", job,
               completions[job].job_tag, completions[job].status, descs[job].job_tag,
               expected_status[job]);
        errors++;
      end
    end
    if ((scenario == 0) &&
        ((expected_reads.size() != 0) || (expected_writes.size() != 0) || (ops_seen != expected_ops)))
    begin
      $error("%0d reads and %0d writes missing, %0d of %0d operations", expected_reads.size(),
             expected_writes.size(), ops_seen, expected_ops);
      errors++;
    end
    foreach (completions[job]) begin
      $display("completion %0d: tag %h status %0d cycles %0d", job, completions[job].job_tag,
               completions[job].status, completions[job].cycles);
    end
    if (errors == 0)
      $display(
          "PASS tb_rns_ctrl: %0d reads, %0d writes, %0d operations",
          reads_seen,
          writes_seen,
          ops_seen
      );
    else $display("FAIL tb_rns_ctrl: %0d errors", errors);
    $finish;
  end

endmodule
