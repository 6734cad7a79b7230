// Public outputs of the two copies of the constant-time miter match cycle for cycle
module apy_core_ct_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                 [1:0] core_disp_job_ready,
    input logic                 [1:0] core_disp_end_valid,
    input apy_pkg::job_end_t    [1:0] core_disp_end,
    input apy_pkg::core_state_t [1:0] core_disp_state,
    input logic                 [1:0] core_dma_cmd_valid,
    input apy_pkg::dma_cmd_t    [1:0] core_dma_cmd,
    input logic                 [1:0] core_dma_seed_valid,
    input apy_pkg::dma_cmd_t    [1:0] core_dma_seed,
    input logic                 [1:0] core_dma_land_credit,
    input logic                 [1:0] core_dma_abort_valid,
    input logic                 [1:0] core_dma_abort_job_id,
    input apy_pkg::flit_t       [1:0] core_noc_req_flit,
    input logic                 [1:0] core_noc_req_valid,
    input logic                 [1:0] core_noc_rsp_credit,
    input logic                 [1:0] core_noc_tgt_req_credit,
    input apy_pkg::flit_t       [1:0] core_noc_tgt_rsp_flit,
    input logic                 [1:0] core_noc_tgt_rsp_valid,
    input logic                 [1:0] bank_noc_req_credit,
    input apy_pkg::flit_t       [1:0] bank_noc_rsp_flit,
    input logic                 [1:0] bank_noc_rsp_valid,
    input logic                 [1:0] bank_key_release_busy,
    input logic                 [1:0] bank_key_reset_busy
);

  // Valids, readies and credits
  a_job_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_job_ready[0] == core_disp_job_ready[1]);
  a_end_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_end_valid[0] == core_disp_end_valid[1]);
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n) core_disp_state[0] == core_disp_state[1]);
  a_cmd_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_cmd_valid[0] == core_dma_cmd_valid[1]);
  a_seed_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_seed_valid[0] == core_dma_seed_valid[1]);
  a_land_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_land_credit[0] == core_dma_land_credit[1]);
  a_abort_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_abort_valid[0] == core_dma_abort_valid[1]);
  a_req_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_req_valid[0] == core_noc_req_valid[1]);
  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_rsp_credit[0] == core_noc_rsp_credit[1]);
  a_tgt_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_tgt_req_credit[0] == core_noc_tgt_req_credit[1]);
  a_tgt_rsp_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_tgt_rsp_valid[0] == core_noc_tgt_rsp_valid[1]);
  a_bank_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_noc_req_credit[0] == bank_noc_req_credit[1]);
  a_bank_rsp_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_noc_rsp_valid[0] == bank_noc_rsp_valid[1]);
  a_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_key_release_busy[0] == bank_key_release_busy[1]) &&
      (bank_key_reset_busy[0] == bank_key_reset_busy[1]));

  // What travels with a valid
  a_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_disp_end_valid[0] |-> core_disp_end[0] == core_disp_end[1]);
  a_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_cmd_valid[0] |-> core_dma_cmd[0] == core_dma_cmd[1]);
  a_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_seed_valid[0] |-> core_dma_seed[0] == core_dma_seed[1]);
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_dma_abort_valid[0] |-> core_dma_abort_job_id[0] == core_dma_abort_job_id[1]);
  a_req_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_req_valid[0] |-> core_noc_req_flit[0].hdr == core_noc_req_flit[1].hdr);
  a_tgt_rsp_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_noc_tgt_rsp_valid[0] |-> core_noc_tgt_rsp_flit[0].hdr == core_noc_tgt_rsp_flit[1].hdr);
  a_bank_rsp_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_noc_rsp_valid[0] |-> bank_noc_rsp_flit[0].hdr == bank_noc_rsp_flit[1].hdr);

endmodule
