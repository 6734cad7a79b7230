// AXI4-Lite register driver, one write and one read at a time
module tb_axil_driver (
    input  logic        clk,
    output logic [11:0] s_axil_awaddr,
    output logic [ 2:0] s_axil_awprot,
    output logic        s_axil_awvalid,
    input  logic        s_axil_awready,
    output logic [31:0] s_axil_wdata,
    output logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_wvalid,
    input  logic        s_axil_wready,
    input  logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_bvalid,
    output logic        s_axil_bready,
    output logic [11:0] s_axil_araddr,
    output logic [ 2:0] s_axil_arprot,
    output logic        s_axil_arvalid,
    input  logic        s_axil_arready,
    input  logic [31:0] s_axil_rdata,
    input  logic [ 1:0] s_axil_rresp,
    input  logic        s_axil_rvalid,
    output logic        s_axil_rready
);
  import tb_pkg::*;

  localparam int unsigned ACCEPT_TIMEOUT = 20000;

  // Edges from a valid asserted in the first cycle allowed by AXI (one edge
  // after rst_n rises) to its handshake. The block leaves reset on the second
  // edge, so the handshake falls on the edge after that.
  localparam int unsigned FIRST_ACCESS_EDGES = 2;

  tb_random random;
  bit first_after_reset;
  longint unsigned release_cycle;
  int unsigned delay_max;
  int unsigned accesses;

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    random = new(seed, 1);
    delay_max = random.range(0, 4);
    first_after_reset = 1'b0;
    release_cycle = 0;
    accesses = 0;
  end

  // Idle bus
  initial begin
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
  end

  // Called on the edge that releases rst_n. Only an access started on that
  // same edge is held to the first-cycle rule.
  function automatic void arm_first_access();
    first_after_reset = 1'b1;
    release_cycle = cycle_count;
  endfunction

  function automatic bit take_first();
    bit first;
    first = first_after_reset && (cycle_count == release_cycle);
    first_after_reset = 1'b0;
    return first;
  endfunction

  function automatic int unsigned pick_delay();
    if (random.percent(10)) begin
      return random.range(0, 12);
    end
    return random.range(0, delay_max);
  endfunction

  task automatic address_phase(input bit write, input logic [11:0] address,
                               input int unsigned delay, input bit first, output bit ok);
    int unsigned edges;
    ok = 1'b0;
    repeat (delay) @(posedge clk);
    if (write) begin
      s_axil_awaddr  <= address;
      s_axil_awprot  <= 3'b000;
      s_axil_awvalid <= 1'b1;
    end else begin
      s_axil_araddr  <= address;
      s_axil_arprot  <= 3'b000;
      s_axil_arvalid <= 1'b1;
    end
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while ((write ? s_axil_awready : s_axil_arready) !== 1'b1 && edges < ACCEPT_TIMEOUT);
    if (write) begin
      s_axil_awvalid <= 1'b0;
    end else begin
      s_axil_arvalid <= 1'b0;
    end
    if (edges >= ACCEPT_TIMEOUT) begin
      fail($sformatf(
           "AXI4-Lite %s address 0x%03x not accepted in %0d cycles",
           write ? "write" : "read",
           address,
           ACCEPT_TIMEOUT
           ));
      return;
    end
    if (first && edges != FIRST_ACCESS_EDGES) begin
      fail($sformatf(
           "first AXI4-Lite %s after reset accepted %0d cycles after valid, expected %0d",
           write ? "write" : "read",
           edges,
           FIRST_ACCESS_EDGES
           ));
    end
    ok = 1'b1;
  endtask

  task automatic data_phase(input logic [31:0] data, input int unsigned delay, input bit first,
                            output bit ok);
    int unsigned edges;
    ok = 1'b0;
    repeat (delay) @(posedge clk);
    s_axil_wdata  <= data;
    s_axil_wstrb  <= 4'hf;
    s_axil_wvalid <= 1'b1;
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (s_axil_wready !== 1'b1 && edges < ACCEPT_TIMEOUT);
    s_axil_wvalid <= 1'b0;
    if (edges >= ACCEPT_TIMEOUT) begin
      fail($sformatf("AXI4-Lite write data not accepted in %0d cycles", ACCEPT_TIMEOUT));
      return;
    end
    if (first && edges != FIRST_ACCESS_EDGES) begin
      fail($sformatf(
           "first AXI4-Lite write data after reset accepted %0d cycles after valid, expected %0d",
           edges,
           FIRST_ACCESS_EDGES
           ));
    end
    ok = 1'b1;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data);
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned ready_delay;
    bit first;

    // AW and W with their own delays
    first = take_first();
    address_delay = first ? 1 : pick_delay();
    data_delay = first ? 1 : pick_delay();
    ready_delay = random.percent(70) ? 0 : random.range(1, 6);
    write_body(address, data, first, address_delay, data_delay, ready_delay);
  endtask

  task automatic write_body(input logic [11:0] address, input logic [31:0] data, input bit first,
                            input int unsigned address_delay, input int unsigned data_delay,
                            input int unsigned ready_delay);
    int unsigned edges;
    bit address_ok;
    bit data_ok;

    fork
      address_phase(1'b1, address, address_delay, first, address_ok);
      data_phase(data, data_delay, first, data_ok);
    join
    if (!address_ok || !data_ok) begin
      return;
    end

    // Response
    s_axil_bready <= (ready_delay == 0);
    edges = 0;
    while (1) begin
      @(posedge clk);
      edges++;
      if (s_axil_bvalid === 1'b1 && s_axil_bready) begin
        break;
      end
      if (edges >= ready_delay) begin
        s_axil_bready <= 1'b1;
      end
      if (edges >= ACCEPT_TIMEOUT) begin
        fail($sformatf(
             "AXI4-Lite write to 0x%03x got no response in %0d cycles", address, ACCEPT_TIMEOUT));
        s_axil_bready <= 1'b0;
        return;
      end
    end
    s_axil_bready <= 1'b0;
    if (s_axil_bresp != RESP_OKAY) begin
      fail($sformatf("AXI4-Lite write to 0x%03x answered BRESP %0d", address, s_axil_bresp));
    end
    accesses++;
    if (verbose) begin
      note($sformatf("register write 0x%03x = 0x%08x", address, data));
    end
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data);
    int unsigned address_delay;
    int unsigned ready_delay;
    bit first;

    first = take_first();
    address_delay = first ? 1 : pick_delay();
    ready_delay = random.percent(70) ? 0 : random.range(1, 6);
    read_body(address, first, address_delay, ready_delay, data);
  endtask

  // A write and a read started in the same cycle. Both count as the first
  // access after reset when the pair is.
  task automatic write_and_read(input logic [11:0] write_address, input logic [31:0] write_data,
                                input logic [11:0] read_address, output logic [31:0] read_data);
    int unsigned address_delay;
    int unsigned data_delay;
    int unsigned write_ready_delay;
    int unsigned read_ready_delay;
    logic [31:0] value;
    bit first;

    first = take_first();
    address_delay = first ? 1 : pick_delay();
    data_delay = first ? 1 : pick_delay();
    write_ready_delay = random.percent(70) ? 0 : random.range(1, 6);
    read_ready_delay = random.percent(70) ? 0 : random.range(1, 6);
    fork
      write_body(write_address, write_data, first, address_delay, data_delay, write_ready_delay);
      read_body(read_address, first, address_delay, read_ready_delay, value);
    join
    read_data = value;
  endtask

  task automatic read_body(input logic [11:0] address, input bit first,
                           input int unsigned address_delay, input int unsigned ready_delay,
                           output logic [31:0] data);
    int unsigned edges;
    bit address_ok;

    data = 'x;
    address_phase(1'b0, address, address_delay, first, address_ok);
    if (!address_ok) begin
      return;
    end

    s_axil_rready <= (ready_delay == 0);
    edges = 0;
    while (1) begin
      @(posedge clk);
      edges++;
      if (s_axil_rvalid === 1'b1 && s_axil_rready) begin
        break;
      end
      if (edges >= ready_delay) begin
        s_axil_rready <= 1'b1;
      end
      if (edges >= ACCEPT_TIMEOUT) begin
        fail($sformatf("AXI4-Lite read of 0x%03x got no data in %0d cycles", address, ACCEPT_TIMEOUT
             ));
        s_axil_rready <= 1'b0;
        return;
      end
    end
    s_axil_rready <= 1'b0;
    data = s_axil_rdata;
    if (s_axil_rresp != RESP_OKAY) begin
      fail($sformatf("AXI4-Lite read of 0x%03x answered RRESP %0d", address, s_axil_rresp));
    end
    accesses++;
    if (verbose) begin
      note($sformatf("register read 0x%03x = 0x%08x", address, data));
    end
  endtask

endmodule
