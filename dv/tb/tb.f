dv/tb/tb_pkg.sv
dv/tb/tb_trace.sv
dv/tb/tb_axil_driver.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_write_checker.sv
dv/tb/tb_quiet_checker.sv
dv/tb/tb_axi_sva.sv
dv/tb/tb_axil_sva.sv
dv/tb/tb_top.sv
