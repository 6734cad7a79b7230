rtl/apy_pkg.sv
rtl/apy_fifo.sv
rtl/apy_credit_tx.sv
rtl/apy_ram_1rw.sv
rtl/apy_keymem_bank.sv
dv/bind/apy_keymem_sva.sv
dv/unit/keybank/tb_keybank.sv
