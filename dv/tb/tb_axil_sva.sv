// Protocol checks of the AXI4-Lite register port and the interrupt
module tb_axil_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        in_reset,
    input logic        started,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        irq
);
  import tb_pkg::*;

  // Requests accepted and not yet answered
  logic address_taken_q;
  logic data_taken_q;
  logic write_open_q;
  logic read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_taken_q <= 1'b0;
      data_taken_q <= 1'b0;
      write_open_q <= 1'b0;
      read_open_q <= 1'b0;
    end else if (in_reset) begin
      address_taken_q <= 1'b0;
      data_taken_q <= 1'b0;
      write_open_q <= 1'b0;
      read_open_q <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        write_open_q <= 1'b0;
      end else if ((address_taken_q || (s_axil_awvalid && s_axil_awready))
                   && (data_taken_q || (s_axil_wvalid && s_axil_wready))) begin
        write_open_q <= 1'b1;
      end
      if ((address_taken_q || (s_axil_awvalid && s_axil_awready))
          && (data_taken_q || (s_axil_wvalid && s_axil_wready))) begin
        address_taken_q <= 1'b0;
        data_taken_q <= 1'b0;
      end else begin
        address_taken_q <= address_taken_q || (s_axil_awvalid && s_axil_awready);
        data_taken_q <= data_taken_q || (s_axil_wvalid && s_axil_wready);
      end
      if (s_axil_rvalid && s_axil_rready) begin
        read_open_q <= 1'b0;
      end else if (s_axil_arvalid && s_axil_arready) begin
        read_open_q <= 1'b1;
      end
    end
  end

  // Quiet in reset, so no transfer is accepted there
  reset_quiet :
  assert property (@(posedge clk) started && in_reset |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else
    fail($sformatf(
         "in reset: AWREADY %b WREADY %b ARREADY %b BVALID %b RVALID %b irq %b",
         $sampled(
             s_axil_awready
         ),
         $sampled(
             s_axil_wready
         ),
         $sampled(
             s_axil_arready
         ),
         $sampled(
             s_axil_bvalid
         ),
         $sampled(
             s_axil_rvalid
         ),
         $sampled(
             irq
         )
         ));

  // Control outputs always known
  known :
  assert property (@(posedge clk) started |-> !$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}
  ))
  else
    fail($sformatf(
         "unknown AXI4-Lite control: AWREADY %b WREADY %b ARREADY %b BVALID %b RVALID %b irq %b",
         $sampled(
             s_axil_awready
         ),
         $sampled(
             s_axil_wready
         ),
         $sampled(
             s_axil_arready
         ),
         $sampled(
             s_axil_bvalid
         ),
         $sampled(
             s_axil_rvalid
         ),
         $sampled(
             irq
         )
         ));

  read_data_known :
  assert property (@(posedge clk) !in_reset && s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail($sformatf("unknown AXI4-Lite read data 0x%08x", $sampled(s_axil_rdata)));

  b_stable :
  assert property (@(posedge clk) !in_reset && s_axil_bvalid && !s_axil_bready |=>
                   in_reset || (s_axil_bvalid && $stable(
      s_axil_bresp
  )))
  else fail("AXI4-Lite BVALID dropped or BRESP changed before BREADY");

  r_stable :
  assert property (@(posedge clk) !in_reset && s_axil_rvalid && !s_axil_rready |=>
                   in_reset || (s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  )))
  else fail("AXI4-Lite RVALID dropped or read data changed before RREADY");

  b_after_write :
  assert property (@(posedge clk) !in_reset && s_axil_bvalid |-> write_open_q)
  else fail("AXI4-Lite write response without a write");

  r_after_read :
  assert property (@(posedge clk) !in_reset && s_axil_rvalid |-> read_open_q)
  else fail("AXI4-Lite read data without a read");

  b_okay :
  assert property (@(posedge clk) !in_reset && s_axil_bvalid |-> s_axil_bresp == RESP_OKAY)
  else fail($sformatf("AXI4-Lite BRESP %0d", $sampled(s_axil_bresp)));

  r_okay :
  assert property (@(posedge clk) !in_reset && s_axil_rvalid |-> s_axil_rresp == RESP_OKAY)
  else fail($sformatf("AXI4-Lite RRESP %0d", $sampled(s_axil_rresp)));

endmodule
