// Test-plan cover points of the completion records and the control port, bound into apy_dispatch
module apy_cover_dispatch
  import apy_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cq_push_valid,
    input logic [7:0] cq_push_status,
    input logic [2:0] read_held,
    input logic [2:0] write_held,
    input logic [7:0] read_chosen,
    input logic [7:0] read_dropped,
    input logic [2:0] desc_count
);

  // Each status code completed
  cover_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cq_push_valid && cq_push_status == STATUS_OK);
  cover_status_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) cq_push_valid && cq_push_status == STATUS_ILLEGAL);
  cover_status_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      cq_push_valid && cq_push_status == STATUS_DESC_ERROR);
  cover_status_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      cq_push_valid && cq_push_status == STATUS_BUS_ERROR);
  cover_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) cq_push_valid && cq_push_status == STATUS_ABORTED);

  // Control commands in flight
  cover_ctl_four_reads :
  cover property (@(posedge clk) disable iff (!rst_n) read_held == 3'd4);
  cover_ctl_four_writes :
  cover property (@(posedge clk) disable iff (!rst_n) write_held == 3'd4);
  cover_ctl_buffer_full_with_reads :
  cover property (@(posedge clk) disable iff (!rst_n) (desc_count != '0) && (read_held != '0) &&
      (3'(desc_count) + read_held == 3'd4));
  cover_ctl_choice_meets_drop :
  cover property (@(posedge clk) disable iff (!rst_n) (read_chosen & read_dropped) != '0);

endmodule

bind apy_dispatch apy_cover_dispatch u_cover_dispatch (
    .clk           (clk),
    .rst_n         (rst_n),
    .cq_push_valid (cq_push_valid),
    .cq_push_status(cq_push_entry.status),
    .read_held     (u_ring.read_held_q),
    .write_held    (u_ring.write_held_q),
    .read_chosen   (u_ring.read_chosen),
    .read_dropped  (u_ring.read_dropped),
    .desc_count    (desc_count)
);
