rtl/apy_pkg.sv
rtl/apy_host_pkg.sv
rtl/apy_rns_pkg.sv
rtl/apy_rns_ctrl_pkg.sv
rtl/apy_fifo.sv
rtl/apy_rr_arb.sv
rtl/apy_csel_add.sv
rtl/apy_dispatch_ring.sv
rtl/apy_rns_jobs.sv
rtl/apy_rns_read_walk.sv
rtl/apy_rns_op_walk.sv
rtl/apy_rns_write_walk.sv
rtl/apy_rns_ctrl.sv
dv/bind/apy_rns_ctrl_sva.sv
dv/rns/unit/ctrl/tb_rns_ctrl.sv
