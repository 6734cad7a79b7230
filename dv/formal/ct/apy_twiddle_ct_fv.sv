// Two-copy miter of the twiddle store: the same seed writes and lookups, each copy its own seed
// data. The answers must come in the same cycles. An address or lookup field is public only while
// its valid is asserted, as the core's proof needs.
module apy_twiddle_ct_fv (
    input logic               clk,
    input logic               rst_n,
    input logic               seed_valid,
    input logic [ 4:0]        seed_addr,
    input logic               req_valid,
    input logic               req_buffer,
    input logic [ 3:0]        req_layers,
    input logic [31:0]        req_q,
    input logic [31:0]        req_qinv,
    input logic [ 1:0][ 11:0] req_index,
    input logic [ 1:0]        req_negate,
    // each copy its own
    input logic [ 1:0][255:0] seed_data,
    input logic [ 1:0][  4:0] own_seed_addr,
    input logic [ 1:0][ 94:0] own_req
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned LANES = 2;

  typedef struct packed {
    logic                   buffer;
    logic [3:0]             layers;
    logic [31:0]            q;
    logic [31:0]            qinv;
    logic [LANES-1:0][11:0] index;
    logic [LANES-1:0]       negate;
  } lookup_t;

  lookup_t              shared_req;
  logic    [COPIES-1:0] rsp_valid;

  assign shared_req = '{
          buffer: req_buffer,
          layers: req_layers,
          q: req_q,
          qinv: req_qinv,
          index: req_index,
          negate: req_negate
      };

  // Reset in the first cycle
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) first_cycle_q <= 1'b0;

  always_comb begin
    if (first_cycle_q) assume (!rst_n);
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    lookup_t req;
    logic [4:0] addr;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES-1:0][31:0] rsp_w;
    /* verilator lint_on UNUSEDSIGNAL */

    assign req  = req_valid ? shared_req : lookup_t'(own_req[c]);
    assign addr = seed_valid ? seed_addr : own_seed_addr[c];

    apy_twiddle #(
        .LANES(LANES)
    ) u_twiddle (
        .clk                  (clk),
        .rst_n                (rst_n),
        .mover_twid_seed_valid(seed_valid),
        .mover_twid_seed_addr (addr),
        .mover_twid_seed_data (seed_data[c]),
        .exec_twid_req_valid  (req_valid),
        .exec_twid_req_buffer (req.buffer),
        .exec_twid_req_layers (req.layers),
        .exec_twid_req_q      (req.q),
        .exec_twid_req_qinv   (req.qinv),
        .exec_twid_req_index  (req.index),
        .exec_twid_req_negate (req.negate),
        .twid_exec_rsp_valid  (rsp_valid[c]),
        .twid_exec_rsp_w      (rsp_w)
    );
  end

  // Public output matches in every cycle, reset included, because the core's proof takes it so
  always_comb begin
    assert (rsp_valid[0] == rsp_valid[1]);
  end

endmodule
