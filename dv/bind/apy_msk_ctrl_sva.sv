// Checker of the mask job control, bound into apy_msk_ctrl
// Some ports are whole structs of which the checker reads a few fields, and
// rst_n feeds both the checker's flops and disable iff.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module apy_msk_ctrl_sva
  import apy_pkg::*;
  import apy_host_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               desc_push_valid,
    input logic               desc_push_ready,
    input logic               desc_pop,
    input logic               desc_refuse,
    input logic               desc_aborted,
    input logic               desc_bad,
    input logic [       31:0] desc_tag,
    input logic [        1:0] live,
    input logic               ctrl_core_job_valid,
    input logic               core_ctrl_job_ready,
    input job_t               ctrl_core_job,
    input logic               end_fire,
    input job_end_t           core_ctrl_end,
    input logic               cq_push_valid,
    input logic               cq_push_ready,
    input compl_entry_t       cq_push_entry,
    input logic               ctrl_core_abort_valid,
    input logic               ctrl_core_abort_job_id,
    input logic               ctrl_mask_rekey,
    input logic [        7:0] reseed_interval,
    input logic [        7:0] started
);

  // Completions follow fetch order
  logic [31:0] order_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (desc_pop) order_q.push_back(desc_tag);
      if (cq_push_valid && cq_push_ready && (order_q.size() != 0)) void'(order_q.pop_front());
    end
  end

  // A refused descriptor completes in the cycle it leaves the queue, so with
  // nothing older waiting it is its own entry
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_push_valid && cq_push_ready |->
      ((order_q.size() != 0) ? (cq_push_entry.job_tag == order_q[0]) :
      (desc_refuse && (cq_push_entry.job_tag == desc_tag))))
  else $error("completion out of fetch order");

  assert property (@(posedge clk) disable iff (!rst_n) cq_push_valid |-> cq_push_ready)
  else $error("completion pushed into a full queue");

  // The ring engine reserves a queue entry before each fetch, so a fetched
  // descriptor never waits
  assert property (@(posedge clk) disable iff (!rst_n) desc_push_valid |-> desc_push_ready)
  else $error("descriptor pushed into a full queue");

  // A refused descriptor completes only behind every job ahead of it
  assert property (@(posedge clk) disable iff (!rst_n) desc_refuse |-> (live == '0))
  else $error("descriptor refused while a job ahead of it is live");

  assert property (@(posedge clk) disable iff (!rst_n) !(desc_refuse && end_fire))
  else $error("two completions in one cycle");

  // A refused descriptor that failed its checks is a descriptor error, also
  // on an aborting ring
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_refuse |->
      (cq_push_entry.status == (desc_bad ? STATUS_DESC_ERROR : STATUS_ABORTED)))
  else $error("refused descriptor completed with the wrong status");

  // An offer to the core holds until taken, unless its ring starts aborting,
  // which withdraws it so that the descriptor is refused instead
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_core_job_valid && !core_ctrl_job_ready |=>
      (ctrl_core_job_valid && $stable(ctrl_core_job)) || (!ctrl_core_job_valid && desc_aborted))
  else $error("job offer dropped or changed");

  // Aborts only for live jobs
  logic [1:0] live_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_before_q <= '0;
    else live_before_q <= live;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_core_abort_valid |-> live_before_q[ctrl_core_abort_job_id])
  else $error("abort of a job that is not in the core");

  // Keys are dropped only at the end of a started job, and then whenever it
  // did not end OK
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_mask_rekey |-> $past(end_fire && (core_ctrl_end.cycles != '0)))
  else $error("rekey without a started job's end");

  assert property (@(posedge clk) disable iff (!rst_n)
      end_fire && (core_ctrl_end.cycles != '0) && (core_ctrl_end.status != STATUS_OK) |=>
      ctrl_mask_rekey)
  else $error("a started job that did not end OK left its keys");

  // The interval is read at each started job's end, so a lowered interval
  // takes effect there and the count may stand above it until then
  logic [7:0] interval;

  assign interval = (reseed_interval == '0) ? 8'd1 : reseed_interval;

  assert property (@(posedge clk) disable iff (!rst_n)
      end_fire && (core_ctrl_end.cycles != '0) && ({1'b0, started} + 9'd1 >= {1'b0, interval}) |=>
      ctrl_mask_rekey)
  else $error("keys kept after RESEED_INTERVAL jobs had started under them");

  assert property (@(posedge clk) disable iff (!rst_n)
      end_fire && (core_ctrl_end.cycles != '0) && (core_ctrl_end.status == STATUS_OK)
      && ({1'b0, started} + 9'd1 < {1'b0, interval}) |=> !ctrl_mask_rekey)
  else $error("keys dropped before RESEED_INTERVAL jobs had started under them");

endmodule

bind apy_msk_ctrl apy_msk_ctrl_sva u_msk_ctrl_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .desc_push_valid       (ring_buf_push_valid),
    .desc_push_ready       (desc_push_ready),
    .desc_pop              (desc_pop),
    .desc_refuse           (desc_refuse),
    .desc_aborted          (desc_aborted),
    .desc_bad              (desc_bad),
    .desc_tag              (desc.job_tag),
    .live                  (live_q),
    .ctrl_core_job_valid   (ctrl_core_job_valid),
    .core_ctrl_job_ready   (core_ctrl_job_ready),
    .ctrl_core_job         (ctrl_core_job),
    .end_fire              (end_fire),
    .core_ctrl_end         (core_ctrl_end),
    .cq_push_valid         (cq_push_valid),
    .cq_push_ready         (cq_push_ready),
    .cq_push_entry         (cq_push_entry),
    .ctrl_core_abort_valid (ctrl_core_abort_valid),
    .ctrl_core_abort_job_id(ctrl_core_abort_job_id),
    .ctrl_mask_rekey       (ctrl_mask_rekey),
    .reseed_interval       (regs_ctrl_reseed_interval),
    .started               (started_q)
);
