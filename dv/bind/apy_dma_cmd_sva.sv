// Key acknowledgement counters and fault lines of the DMA's command table
module apy_dma_cmd_sva
  import apy_pkg::*;
  import apy_dma_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned ENTRY_W = 4,
    parameter int unsigned COUNT_W = 9
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  rd_cmd_key_sent_valid,
    input logic       [ENTRY_W-1:0]              rd_cmd_key_sent_entry,
    input key_event_t                            wr_cmd_key,
    input logic       [ENTRIES-1:0][COUNT_W-1:0] acks_q,
    input logic                                  accept_fire,
    input logic       [ENTRY_W-1:0]              entry_free_index,
    input logic                                  cmd_out_notice_valid,
    input logic                                  out_cmd_notice_grant,
    input logic       [ENTRY_W-1:0]              notice_index,
    input notice_t                               notice_data
);

  logic        lowest_valid_q[ENTRIES];
  logic [11:0] lowest_line_q [ENTRIES];

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic up;
    logic down;

    logic up_q;
    logic down_q;
    logic [COUNT_W-1:0] acks_past_q;

    assign up   = rd_cmd_key_sent_valid && (rd_cmd_key_sent_entry == ENTRY_W'(e));
    assign down = wr_cmd_key.valid && wr_cmd_key.ack && (wr_cmd_key.entry == ENTRY_W'(e));

    // Last cycle's events and count, registered here so that both simulators
    // sample them alike
    always_ff @(posedge clk) begin
      up_q <= up;
      down_q <= down;
      acks_past_q <= acks_q[e];
    end

    acks_rise_on_send :
    assert property (@(posedge clk) disable iff (!rst_n) (acks_q[e] > acks_past_q) |-> up_q)
    else $error("key acknowledgement count of entry %0d rose without a key write sent", e);

    acks_fall_on_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (acks_q[e] < acks_past_q) && (acks_q[e] != '0) |-> down_q)
    else $error("key acknowledgement count of entry %0d fell without an acknowledgement", e);

    // Lowest faulting line since the entry was taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lowest_valid_q[e] <= 1'b0;
        lowest_line_q[e]  <= '0;
      end else if (accept_fire && (entry_free_index == ENTRY_W'(e))) begin
        lowest_valid_q[e] <= 1'b0;
      end else if (wr_cmd_key.valid && wr_cmd_key.fault && (wr_cmd_key.entry == ENTRY_W'(e))
          && (!lowest_valid_q[e] || (wr_cmd_key.line < lowest_line_q[e]))) begin
        lowest_valid_q[e] <= 1'b1;
        lowest_line_q[e]  <= wr_cmd_key.line;
      end
    end

    acks_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) down |-> (acks_q[e] != '0) || up)
    else $error("key acknowledgement of entry %0d with none outstanding", e);
  end

  notice_lowest_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_out_notice_valid && out_cmd_notice_grant |->
                       (notice_data.fault_line_valid == lowest_valid_q[notice_index])
                       && (!lowest_valid_q[notice_index]
                           || (notice_data.fault_line == lowest_line_q[notice_index])))
  else $error("notice of entry %0d does not carry its lowest faulting line", notice_index);

endmodule

bind apy_dma_cmd apy_dma_cmd_sva #(
    .ENTRIES(CMD_ENTRIES),
    .ENTRY_W(ENTRY_W),
    .COUNT_W(ACK_COUNT_W)
) u_dma_cmd_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rd_cmd_key_sent_valid(rd_cmd_key_sent_valid),
    .rd_cmd_key_sent_entry(rd_cmd_key_sent_entry),
    .wr_cmd_key           (wr_cmd_key),
    .acks_q               (acks_q),
    .accept_fire          (accept_fire),
    .entry_free_index     (entry_free_index),
    .cmd_out_notice_valid (cmd_out_notice_valid),
    .out_cmd_notice_grant (out_cmd_notice_grant),
    .notice_index         (notice_index),
    .notice_data          (notice_data)
);
