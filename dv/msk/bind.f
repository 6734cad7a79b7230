dv/bind/apy_msk_core_sva.sv
dv/bind/apy_msk_dma_sva.sv
dv/bind/apy_msk_ctrl_sva.sv
dv/bind/apy_msk_top_sva.sv
dv/bind/apy_msk_lane_sva.sv
dv/bind/apy_msk_cross_sva.sv
dv/bind/apy_msk_mask_sva.sv
dv/bind/apy_msk_reduce_sva.sv
dv/bind/apy_msk_seed_sva.sv
dv/bind/apy_msk_trivium_sva.sv
dv/bind/apy_exec_sva.sv
dv/bind/apy_exec_stream_sva.sv
dv/bind/apy_seq_sva.sv
dv/bind/apy_spad_sva.sv
dv/bind/apy_twiddle_sva.sv
dv/bind/apy_mover_sva.sv
dv/bind/apy_mover_arb_sva.sv
dv/bind/apy_lane_sva.sv
dv/bind/apy_mont_mul_sva.sv
dv/bind/apy_msk_dma_ct_sva.sv
dv/bind/apy_rst_sync_sva.sv
