-f rtl/core.f
rtl/apy_keymem_bank.sv
rtl/apy_ram_1rw.sv
dv/formal/ct/apy_core_ct_sva.sv
dv/formal/ct/apy_core_ct_pair.sv
dv/formal/ct/tb_core_ct.sv
