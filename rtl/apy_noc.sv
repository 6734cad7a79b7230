// Network between the initiators (cores, DMA) and the targets (key banks, core target ports).
// Requests and responses travel on separate planes, so a response never waits behind a request.
// We compute each flit's output from hdr.dst as it enters and stamp hdr.src with the port it came
// in on, so a response always returns to the real requester. Cores reach only the key banks and
// core target ports answer only the DMA, and a flit with any other destination is dropped.
module apy_noc #(
    parameter int unsigned CORES = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // request plane inputs: initiators 0..CORES-1 are cores, CORES is the DMA
    input  apy_pkg::flit_t [                     CORES:0] init_noc_req_flit,
    input  logic           [                     CORES:0] init_noc_req_valid,
    output logic           [                     CORES:0] noc_init_req_credit,
    // request plane outputs: targets 0..15 are key banks, 16 + c is core c
    output apy_pkg::flit_t [apy_pkg::KEY_BANKS+CORES-1:0] noc_tgt_req_flit,
    output logic           [apy_pkg::KEY_BANKS+CORES-1:0] noc_tgt_req_valid,
    input  logic           [apy_pkg::KEY_BANKS+CORES-1:0] tgt_noc_req_credit,
    // response plane inputs, numbered as the targets
    input  apy_pkg::flit_t [apy_pkg::KEY_BANKS+CORES-1:0] tgt_noc_rsp_flit,
    input  logic           [apy_pkg::KEY_BANKS+CORES-1:0] tgt_noc_rsp_valid,
    output logic           [apy_pkg::KEY_BANKS+CORES-1:0] noc_tgt_rsp_credit,
    // response plane outputs, numbered as the initiators
    output apy_pkg::flit_t [                     CORES:0] noc_init_rsp_flit,
    output logic           [                     CORES:0] noc_init_rsp_valid,
    input  logic           [                     CORES:0] init_noc_rsp_credit
);

  import apy_pkg::*;

  localparam int unsigned INITIATORS = CORES + 1;
  localparam int unsigned TARGETS = KEY_BANKS + CORES;
  localparam int unsigned REQ_ROUTE_W = $clog2(TARGETS + 1);
  localparam int unsigned RSP_ROUTE_W = $clog2(INITIATORS + 1);
  localparam logic [REQ_ROUTE_W-1:0] REQ_DROP = REQ_ROUTE_W'(TARGETS);
  localparam logic [RSP_ROUTE_W-1:0] RSP_DROP = RSP_ROUTE_W'(INITIATORS);

  flit_t [INITIATORS-1:0]                  request_flit;
  logic  [INITIATORS-1:0][REQ_ROUTE_W-1:0] request_route;
  flit_t [   TARGETS-1:0]                  response_flit;
  logic  [   TARGETS-1:0][RSP_ROUTE_W-1:0] response_route;

  // Request routes
  for (genvar i = 0; i < INITIATORS; i++) begin : g_request_route
    node_t destination;

    assign destination = init_noc_req_flit[i].hdr.dst;

    always_comb begin
      request_flit[i] = init_noc_req_flit[i];
      request_flit[i].hdr.src = (i == CORES) ? dma_node() : core_node(4'(i));

      request_route[i] = REQ_DROP;
      if (destination.kind == NODE_BANK) begin
        request_route[i] = REQ_ROUTE_W'(destination.index);
      end else if ((destination.kind == NODE_CORE) && (i == CORES) &&
                   (32'(destination.index) < CORES)) begin
        request_route[i] = REQ_ROUTE_W'(KEY_BANKS + 32'(destination.index));
      end
    end
  end

  // Response routes
  for (genvar t = 0; t < TARGETS; t++) begin : g_response_route
    node_t destination;

    assign destination = tgt_noc_rsp_flit[t].hdr.dst;

    always_comb begin
      response_flit[t] = tgt_noc_rsp_flit[t];
      response_flit[t].hdr.src = (t < KEY_BANKS) ? bank_node(4'(t)) : core_node(4'(t - KEY_BANKS));

      response_route[t] = RSP_DROP;
      if (destination.kind == NODE_DMA) begin
        response_route[t] = RSP_ROUTE_W'(CORES);
      end else if ((destination.kind == NODE_CORE) && (t < KEY_BANKS) &&
                   (32'(destination.index) < CORES)) begin
        response_route[t] = RSP_ROUTE_W'(destination.index);
      end
    end
  end

  apy_noc_plane #(
      .INPUTS     (INITIATORS),
      .OUTPUTS    (TARGETS),
      .LOW_OUTPUTS(KEY_BANKS),
      .LOW_DEPTH  (BANK_RX_DEPTH),
      .HIGH_DEPTH (CORE_TGT_RX_DEPTH),
      .ROUTE_W    (REQ_ROUTE_W)
  ) u_request_plane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sender_plane_flit    (request_flit),
      .sender_plane_route   (request_route),
      .sender_plane_valid   (init_noc_req_valid),
      .plane_sender_credit  (noc_init_req_credit),
      .plane_receiver_flit  (noc_tgt_req_flit),
      .plane_receiver_valid (noc_tgt_req_valid),
      .receiver_plane_credit(tgt_noc_req_credit)
  );

  apy_noc_plane #(
      .INPUTS     (TARGETS),
      .OUTPUTS    (INITIATORS),
      .LOW_OUTPUTS(CORES),
      .LOW_DEPTH  (CORE_INIT_RX_DEPTH),
      .HIGH_DEPTH (DMA_INIT_RX_DEPTH),
      .ROUTE_W    (RSP_ROUTE_W)
  ) u_response_plane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sender_plane_flit    (response_flit),
      .sender_plane_route   (response_route),
      .sender_plane_valid   (tgt_noc_rsp_valid),
      .plane_sender_credit  (noc_tgt_rsp_credit),
      .plane_receiver_flit  (noc_init_rsp_flit),
      .plane_receiver_valid (noc_init_rsp_valid),
      .receiver_plane_credit(init_noc_rsp_credit)
  );

endmodule
