[tasks]
bank
bmc
cover

[options]
bank: mode bmc
bank: depth 11
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
timeout 900

[engines]
bank: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
# units not named here are found by module name in rtl
bank: read_slang -D APY_FV_PAINTED=apy_keymem_bank_fv.painted_q -D APY_FV_LINE=5 -y rtl apy_ram_1rw_free.sv apy_keymem_bank_fv.sv --top apy_keymem_bank_fv
bank: prep -top apy_keymem_bank_fv
~bank: read_slang -D APY_FV_PAINTED=apy_keymem_fv.painted_q -y rtl apy_ram_1rw_free.sv apy_keymem_fv.sv --top apy_keymem_fv
~bank: prep -top apy_keymem_fv

[files]
rtl ../../../rtl
apy_ram_1rw_free.sv
apy_keymem_fv.sv
apy_keymem_bank_fv.sv
