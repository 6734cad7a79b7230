// Test-plan cover points of the completion records, bound into apy_dispatch
module apy_cover_dispatch
  import apy_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cq_push_valid,
    input logic [7:0] cq_push_status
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

endmodule

bind apy_dispatch apy_cover_dispatch u_cover_dispatch (
    .clk           (clk),
    .rst_n         (rst_n),
    .cq_push_valid (cq_push_valid),
    .cq_push_status(cq_push_entry.status)
);
