// Scoreboard of the core sequencer: one entry per instruction in flight
module apy_seq_score
  import apy_seq_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // issue
    input  logic                           alloc_valid,
    input  logic        [ENTRY_W-1:0]      alloc_entry,
    input  resource_t                      alloc_reads,
    input  resource_t                      alloc_writes,
    input  logic        [        7:0]      alloc_index,
    // completion
    input  entry_mask_t                    clear,
    // state
    output entry_mask_t                    entry_valid,
    output resource_t                      reads_busy,
    output resource_t                      writes_busy,
    output logic        [ENTRIES-1:0][7:0] entry_index
);

  entry_mask_t valid_q;
  resource_t reads_q[ENTRIES];
  resource_t writes_q[ENTRIES];
  logic [7:0] index_q[ENTRIES];

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        reads_q[e]  <= '0;
        writes_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (alloc_valid && (alloc_entry == ENTRY_W'(e))) begin
          valid_q[e]  <= 1'b1;
          reads_q[e]  <= alloc_reads;
          writes_q[e] <= alloc_writes;
        end else if (clear[e]) begin
          valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // Instruction index, read for error reports and to rank key faults
  always_ff @(posedge clk) begin
    if (alloc_valid) index_q[alloc_entry] <= alloc_index;
  end

  // Resources held by entries in flight
  always_comb begin
    reads_busy  = '0;
    writes_busy = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e]) begin
        reads_busy  = reads_busy | reads_q[e];
        writes_busy = writes_busy | writes_q[e];
      end
      entry_index[e] = index_q[e];
    end
  end

  assign entry_valid = valid_q;

endmodule
