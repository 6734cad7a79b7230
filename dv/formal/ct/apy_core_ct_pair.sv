// Two copies of a core and a key bank for the constant-time miters. Headers and public data go
// to both copies, and each copy gets its own secret flit data.
module apy_core_ct_pair #(
    parameter int unsigned LANES    = 2,
    parameter bit          KEY_BANK = 1'b1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // core, public
    input  logic                                             disp_core_job_valid,
    input  apy_pkg::job_t                                    disp_core_job,
    input  logic                                             disp_core_end_ready,
    input  logic                                             disp_core_abort_valid,
    input  logic                                             disp_core_abort_job_id,
    input  logic                                             dma_core_cmd_ready,
    input  logic                                             dma_core_seed_ready,
    input  logic                                             dma_core_abort_done,
    input  logic                 [               1:0]        dma_core_bus_error,
    input  logic                                             noc_core_req_credit,
    input  apy_pkg::flit_hdr_t                               noc_core_rsp_hdr,
    input  logic                                             noc_core_rsp_valid,
    input  apy_pkg::flit_hdr_t                               noc_core_tgt_req_hdr,
    input  logic                 [             255:0]        noc_core_tgt_req_public_data,
    input  logic                                             noc_core_tgt_req_valid,
    input  logic                                             noc_core_tgt_rsp_credit,
    // core, secret
    input  logic                 [               1:0][255:0] noc_core_rsp_data,
    input  logic                 [               1:0][255:0] noc_core_tgt_req_secret_data,
    // key bank, public
    input  apy_pkg::flit_hdr_t                               noc_bank_req_hdr,
    input  logic                                             noc_bank_req_valid,
    input  logic                                             noc_bank_rsp_credit,
    input  logic                                             key_bank_release_start,
    input  logic                 [apy_pkg::CTX_W-1:0]        key_bank_release_ctx,
    // key bank, secret
    input  logic                 [               1:0][255:0] noc_bank_req_data,
    // outputs of each copy
    output logic                 [               1:0]        core_disp_job_ready,
    output logic                 [               1:0]        core_disp_end_valid,
    output apy_pkg::job_end_t    [               1:0]        core_disp_end,
    output apy_pkg::core_state_t [               1:0]        core_disp_state,
    output logic                 [               1:0]        core_dma_cmd_valid,
    output apy_pkg::dma_cmd_t    [               1:0]        core_dma_cmd,
    output logic                 [               1:0]        core_dma_seed_valid,
    output apy_pkg::dma_cmd_t    [               1:0]        core_dma_seed,
    output logic                 [               1:0]        core_dma_land_credit,
    output logic                 [               1:0]        core_dma_abort_valid,
    output logic                 [               1:0]        core_dma_abort_job_id,
    output apy_pkg::flit_t       [               1:0]        core_noc_req_flit,
    output logic                 [               1:0]        core_noc_req_valid,
    output logic                 [               1:0]        core_noc_rsp_credit,
    output logic                 [               1:0]        core_noc_tgt_req_credit,
    output apy_pkg::flit_t       [               1:0]        core_noc_tgt_rsp_flit,
    output logic                 [               1:0]        core_noc_tgt_rsp_valid,
    output logic                 [               1:0]        bank_noc_req_credit,
    output apy_pkg::flit_t       [               1:0]        bank_noc_rsp_flit,
    output logic                 [               1:0]        bank_noc_rsp_valid,
    output logic                 [               1:0]        bank_key_release_busy,
    output logic                 [               1:0]        bank_key_reset_busy
);

  import apy_pkg::*;

  localparam int unsigned COPIES = 2;

  // Program beats and notices are public, scratchpad and seed data is secret
  logic tgt_req_secret;

  assign tgt_req_secret = (noc_core_tgt_req_hdr.ftype == FLIT_SPAD_WR) ||
      (noc_core_tgt_req_hdr.ftype == FLIT_SEED_WR);

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    flit_t rsp_flit;
    flit_t tgt_req_flit;
    flit_t bank_req_flit;

    assign rsp_flit = '{hdr: noc_core_rsp_hdr, data: noc_core_rsp_data[c]};
    assign tgt_req_flit = '{
            hdr: noc_core_tgt_req_hdr,
            data: tgt_req_secret ? noc_core_tgt_req_secret_data[c] : noc_core_tgt_req_public_data
        };
    assign bank_req_flit = '{hdr: noc_bank_req_hdr, data: noc_bank_req_data[c]};

    apy_core #(
        .CORE_ID(0),
        .LANES  (LANES)
    ) u_core (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .disp_core_job_valid    (disp_core_job_valid),
        .core_disp_job_ready    (core_disp_job_ready[c]),
        .disp_core_job          (disp_core_job),
        .core_disp_end_valid    (core_disp_end_valid[c]),
        .disp_core_end_ready    (disp_core_end_ready),
        .core_disp_end          (core_disp_end[c]),
        .disp_core_abort_valid  (disp_core_abort_valid),
        .disp_core_abort_job_id (disp_core_abort_job_id),
        .core_disp_state        (core_disp_state[c]),
        .core_dma_cmd_valid     (core_dma_cmd_valid[c]),
        .dma_core_cmd_ready     (dma_core_cmd_ready),
        .core_dma_cmd           (core_dma_cmd[c]),
        .core_dma_seed_valid    (core_dma_seed_valid[c]),
        .dma_core_seed_ready    (dma_core_seed_ready),
        .core_dma_seed          (core_dma_seed[c]),
        .core_dma_land_credit   (core_dma_land_credit[c]),
        .core_dma_abort_valid   (core_dma_abort_valid[c]),
        .core_dma_abort_job_id  (core_dma_abort_job_id[c]),
        .dma_core_abort_done    (dma_core_abort_done),
        .dma_core_bus_error     (dma_core_bus_error),
        .core_noc_req_flit      (core_noc_req_flit[c]),
        .core_noc_req_valid     (core_noc_req_valid[c]),
        .noc_core_req_credit    (noc_core_req_credit),
        .noc_core_rsp_flit      (rsp_flit),
        .noc_core_rsp_valid     (noc_core_rsp_valid),
        .core_noc_rsp_credit    (core_noc_rsp_credit[c]),
        .noc_core_tgt_req_flit  (tgt_req_flit),
        .noc_core_tgt_req_valid (noc_core_tgt_req_valid),
        .core_noc_tgt_req_credit(core_noc_tgt_req_credit[c]),
        .core_noc_tgt_rsp_flit  (core_noc_tgt_rsp_flit[c]),
        .core_noc_tgt_rsp_valid (core_noc_tgt_rsp_valid[c]),
        .noc_core_tgt_rsp_credit(noc_core_tgt_rsp_credit)
    );

    if (KEY_BANK) begin : g_bank
      apy_keymem_bank #(
          .BANK(0)
      ) u_bank (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .noc_bank_req_flit     (bank_req_flit),
          .noc_bank_req_valid    (noc_bank_req_valid),
          .bank_noc_req_credit   (bank_noc_req_credit[c]),
          .bank_noc_rsp_flit     (bank_noc_rsp_flit[c]),
          .bank_noc_rsp_valid    (bank_noc_rsp_valid[c]),
          .noc_bank_rsp_credit   (noc_bank_rsp_credit),
          .key_bank_release_start(key_bank_release_start),
          .key_bank_release_ctx  (key_bank_release_ctx),
          .bank_key_release_busy (bank_key_release_busy[c]),
          .bank_key_reset_busy   (bank_key_reset_busy[c])
      );
    end else begin : g_no_bank
      assign bank_noc_req_credit[c] = 1'b0;
      assign bank_noc_rsp_flit[c] = '0;
      assign bank_noc_rsp_valid[c] = 1'b0;
      assign bank_key_release_busy[c] = 1'b0;
      assign bank_key_reset_busy[c] = 1'b0;
    end
  end

endmodule
