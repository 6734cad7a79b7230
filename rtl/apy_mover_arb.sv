// Shares the scratchpad mover ports between the target port and the key port. When both
// wait on one bank port they take turns. A word that has waited 16 cycles for a bank the
// compute pipeline holds raises mover_exec_steal for one cycle, and again every 16 cycles.
module apy_mover_arb
  import apy_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // target port
    input  logic [SPAD_BANKS-1:0]                 tgt_spad_wr_req,
    input  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] tgt_spad_wr_row,
    input  logic [SPAD_BANKS-1:0][    WORD_W-1:0] tgt_spad_wr_data,
    output logic [SPAD_BANKS-1:0]                 spad_tgt_wr_grant,
    input  logic [SPAD_BANKS-1:0]                 tgt_spad_rd_req,
    input  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] tgt_spad_rd_row,
    output logic [SPAD_BANKS-1:0]                 spad_tgt_rd_grant,
    // key port
    input  logic [SPAD_BANKS-1:0]                 key_spad_wr_req,
    input  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] key_spad_wr_row,
    input  logic [SPAD_BANKS-1:0][    WORD_W-1:0] key_spad_wr_data,
    output logic [SPAD_BANKS-1:0]                 spad_key_wr_grant,
    input  logic [SPAD_BANKS-1:0]                 key_spad_rd_req,
    input  logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] key_spad_rd_row,
    output logic [SPAD_BANKS-1:0]                 spad_key_rd_grant,
    // scratchpad mover ports
    output logic [SPAD_BANKS-1:0]                 mover_spad_wr_req,
    output logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] mover_spad_wr_row,
    output logic [SPAD_BANKS-1:0][    WORD_W-1:0] mover_spad_wr_data,
    input  logic [SPAD_BANKS-1:0]                 spad_mover_wr_grant,
    output logic [SPAD_BANKS-1:0]                 mover_spad_rd_req,
    output logic [SPAD_BANKS-1:0][SPAD_ROW_W-1:0] mover_spad_rd_row,
    input  logic [SPAD_BANKS-1:0]                 spad_mover_rd_grant,
    // compute pipeline
    output logic                                  mover_exec_steal
);

  localparam int unsigned STEAL_WAIT = 16;
  localparam int unsigned WAIT_W = $clog2(STEAL_WAIT);

  logic [SPAD_BANKS-1:0]             wr_pick_key;
  logic [SPAD_BANKS-1:0]             rd_pick_key;
  logic [SPAD_BANKS-1:0]             wr_key_first_q;
  logic [SPAD_BANKS-1:0]             rd_key_first_q;
  logic [SPAD_BANKS-1:0]             wr_waiting;
  logic [SPAD_BANKS-1:0]             rd_waiting;
  logic [SPAD_BANKS-1:0][WAIT_W-1:0] wr_wait_q;
  logic [SPAD_BANKS-1:0][WAIT_W-1:0] rd_wait_q;
  logic                              steal_q;

  // Owner per bank
  assign wr_pick_key = key_spad_wr_req & (~tgt_spad_wr_req | wr_key_first_q);
  assign rd_pick_key = key_spad_rd_req & (~tgt_spad_rd_req | rd_key_first_q);

  assign mover_spad_wr_req = tgt_spad_wr_req | key_spad_wr_req;
  assign mover_spad_rd_req = tgt_spad_rd_req | key_spad_rd_req;
  always_comb begin
    for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
      mover_spad_wr_row[b]  = wr_pick_key[b] ? key_spad_wr_row[b] : tgt_spad_wr_row[b];
      mover_spad_wr_data[b] = wr_pick_key[b] ? key_spad_wr_data[b] : tgt_spad_wr_data[b];
      mover_spad_rd_row[b]  = rd_pick_key[b] ? key_spad_rd_row[b] : tgt_spad_rd_row[b];
    end
  end

  assign spad_key_wr_grant = spad_mover_wr_grant & wr_pick_key;
  assign spad_tgt_wr_grant = spad_mover_wr_grant & ~wr_pick_key & tgt_spad_wr_req;
  assign spad_key_rd_grant = spad_mover_rd_grant & rd_pick_key;
  assign spad_tgt_rd_grant = spad_mover_rd_grant & ~rd_pick_key & tgt_spad_rd_req;

  // The loser of a granted bank goes first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_key_first_q <= '0;
      rd_key_first_q <= '0;
    end else begin
      for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
        if (spad_mover_wr_grant[b]) wr_key_first_q[b] <= !wr_pick_key[b];
        if (spad_mover_rd_grant[b]) rd_key_first_q[b] <= !rd_pick_key[b];
      end
    end
  end

  // Wait counters per bank port
  assign wr_waiting = mover_spad_wr_req & ~spad_mover_wr_grant;
  assign rd_waiting = mover_spad_rd_req & ~spad_mover_rd_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wait_q <= '0;
      rd_wait_q <= '0;
      steal_q   <= 1'b0;
    end else begin
      steal_q <= 1'b0;
      for (int unsigned b = 0; b < SPAD_BANKS; b++) begin
        wr_wait_q[b] <= wr_waiting[b] ? wr_wait_q[b] + 1'b1 : '0;
        rd_wait_q[b] <= rd_waiting[b] ? rd_wait_q[b] + 1'b1 : '0;
        if ((wr_waiting[b] && (wr_wait_q[b] == '1)) || (rd_waiting[b] && (rd_wait_q[b] == '1))) begin
          steal_q <= 1'b1;
        end
      end
    end
  end

  assign mover_exec_steal = steal_q;

endmodule
