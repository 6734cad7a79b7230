rtl/apy_pkg.sv
rtl/apy_fifo.sv
rtl/apy_ram_1r1w.sv
rtl/apy_fifo_ram.sv
dv/unit/fifo_ram/tb_fifo_ram_pair.sv
dv/unit/fifo_ram/tb_fifo_ram.sv
