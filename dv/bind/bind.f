dv/bind/apy_dispatch_sva.sv
dv/bind/apy_dma_sva.sv
dv/bind/apy_exec_stream_sva.sv
dv/bind/apy_exec_sva.sv
dv/bind/apy_host_sva.sv
dv/bind/apy_keymem_sva.sv
dv/bind/apy_keyport_sva.sv
dv/bind/apy_lane_sva.sv
dv/bind/apy_mont_mul_sva.sv
dv/bind/apy_mover_sva.sv
dv/bind/apy_noc_sva.sv
dv/bind/apy_seq_sva.sv
dv/bind/apy_spad_sva.sv
dv/bind/apy_twiddle_sva.sv
dv/bind/apy_perf_monitor.sv
dv/bind/apy_mover_arb_sva.sv
dv/bind/apy_dma_cmd_sva.sv
dv/bind/apy_mont_mul_formal_sva.sv
dv/bind/apy_noc_formal_sva.sv
dv/bind/apy_keymem_formal_sva.sv
dv/bind/apy_rst_sync_sva.sv
