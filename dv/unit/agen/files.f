rtl/apy_pkg.sv
rtl/apy_exec_pkg.sv
rtl/apy_agen.sv
dv/unit/agen/tb_agen_lanes.sv
dv/unit/agen/tb_agen.sv
