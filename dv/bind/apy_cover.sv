// Test-plan cover points of one core, bound into apy_core
// The command structs come in whole and the cover points read only their opcode and fault fields.
/* verilator lint_off UNUSEDSIGNAL */
module apy_cover
  import apy_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      seq_exec_cmd_valid,
    input logic      exec_seq_cmd_ready,
    input exec_cmd_t seq_exec_cmd,
    input logic      exec_seq_idle,
    input logic      seq_key_cmd_valid,
    input logic      key_seq_cmd_ready,
    input key_cmd_t  seq_key_cmd,
    input logic      core_dma_cmd_valid,
    input logic      dma_core_cmd_ready,
    input dma_cmd_t  core_dma_cmd,
    input logic      core_dma_seed_valid,
    input logic      dma_core_seed_ready,
    input logic      mover_exec_steal,
    input logic      key_seq_done_valid,
    input cmd_done_t key_seq_done,
    input logic      mover_seq_notice_valid,
    input cmd_done_t mover_seq_notice
);

  logic exec_issue;
  logic key_issue;
  logic dma_issue;

  assign exec_issue = seq_exec_cmd_valid && exec_seq_cmd_ready;
  assign key_issue  = seq_key_cmd_valid && key_seq_cmd_ready;
  assign dma_issue  = core_dma_cmd_valid && dma_core_cmd_ready;

  // Each opcode issued
  cover_op_ntt :
  cover property (@(posedge clk) disable iff (!rst_n) exec_issue && seq_exec_cmd.op == OP_NTT);
  cover_op_intt :
  cover property (@(posedge clk) disable iff (!rst_n) exec_issue && seq_exec_cmd.op == OP_INTT);
  cover_op_pmul :
  cover property (@(posedge clk) disable iff (!rst_n) exec_issue && seq_exec_cmd.op == OP_PMUL);
  cover_op_padd :
  cover property (@(posedge clk) disable iff (!rst_n) exec_issue && seq_exec_cmd.op == OP_PADD);
  cover_op_psub :
  cover property (@(posedge clk) disable iff (!rst_n) exec_issue && seq_exec_cmd.op == OP_PSUB);
  cover_op_basemul :
  cover property (@(posedge clk) disable iff (!rst_n) exec_issue && seq_exec_cmd.op == OP_BASEMUL);
  cover_op_kload :
  cover property (@(posedge clk) disable iff (!rst_n) key_issue && !seq_key_cmd.store);
  cover_op_kstore :
  cover property (@(posedge clk) disable iff (!rst_n) key_issue && seq_key_cmd.store);
  cover_op_hload :
  cover property (@(posedge clk) disable iff (!rst_n) dma_issue && core_dma_cmd.op == DMA_HLOAD);
  cover_op_hstore :
  cover property (@(posedge clk) disable iff (!rst_n) dma_issue && core_dma_cmd.op == DMA_HSTORE);
  cover_op_keyload :
  cover property (@(posedge clk) disable iff (!rst_n) dma_issue && core_dma_cmd.op == DMA_KEYLOAD);
  cover_op_keystore :
  cover property (@(posedge clk) disable iff (!rst_n) dma_issue && core_dma_cmd.op == DMA_KEYSTORE);
  cover_prog_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) dma_issue && core_dma_cmd.op == DMA_PROG);
  cover_seed_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) core_dma_seed_valid && dma_core_seed_ready);

  // Compute streams
  cover_two_streams_busy :
  cover property (@(posedge clk) disable iff (!rst_n) !exec_seq_cmd_ready);
  cover_steal_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) mover_exec_steal && !exec_seq_idle);

  // Key faults, from the key port and from DMA notices
  cover_kload_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      key_seq_done_valid && key_seq_done.fault_count != '0);
  cover_keyload_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      mover_seq_notice_valid && mover_seq_notice.fault_count != '0);
  cover_notice_error :
  cover property (@(posedge clk) disable iff (!rst_n) mover_seq_notice_valid && mover_seq_notice.error);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind apy_core apy_cover u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_exec_cmd_valid    (seq_exec_cmd_valid),
    .exec_seq_cmd_ready    (exec_seq_cmd_ready),
    .seq_exec_cmd          (seq_exec_cmd),
    .exec_seq_idle         (exec_seq_idle),
    .seq_key_cmd_valid     (seq_key_cmd_valid),
    .key_seq_cmd_ready     (key_seq_cmd_ready),
    .seq_key_cmd           (seq_key_cmd),
    .core_dma_cmd_valid    (core_dma_cmd_valid),
    .dma_core_cmd_ready    (dma_core_cmd_ready),
    .core_dma_cmd          (core_dma_cmd),
    .core_dma_seed_valid   (core_dma_seed_valid),
    .dma_core_seed_ready   (dma_core_seed_ready),
    .mover_exec_steal      (mover_exec_steal),
    .key_seq_done_valid    (key_seq_done_valid),
    .key_seq_done          (key_seq_done),
    .mover_seq_notice_valid(mover_seq_notice_valid),
    .mover_seq_notice      (mover_seq_notice)
);
