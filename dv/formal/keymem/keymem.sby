[tasks]
bank
network
cover

[options]
bank: mode prove
bank: depth 1
network: mode prove
network: depth 2
cover: mode cover
cover: depth 12
timeout 900

[engines]
bank: smtbmc boolector
network: smtbmc yices
cover: smtbmc yices

[script]
# units not named here are found by module name in rtl
bank: read_slang -D APY_FV_PAINTED=apy_keymem_bank_fv.u_owner.painted_q -y rtl apy_ram_1rw_free.sv apy_keymem_fv_owner.sv apy_keymem_fv_requester.sv apy_keymem_fv_setup.sv apy_keymem_fv_invariants.sv apy_keymem_bank_fv.sv --top apy_keymem_bank_fv
bank: prep -top apy_keymem_bank_fv
network: read_slang -D APY_FV_PAINTED=apy_keymem_fv.u_owner.painted_q -y rtl apy_ram_1rw_free.sv apy_keymem_fv_owner.sv apy_keymem_fv_requester.sv apy_keymem_fv_setup.sv apy_keymem_fv_invariants.sv apy_keymem_fv_queue.sv apy_keymem_fv.sv --top apy_keymem_fv
cover: read_slang -D APY_FV_AFTER_SWEEP -D APY_FV_PAINTED=apy_keymem_fv.u_owner.painted_q -y rtl apy_ram_1rw_free.sv apy_keymem_fv_owner.sv apy_keymem_fv_requester.sv apy_keymem_fv_setup.sv apy_keymem_fv_invariants.sv apy_keymem_fv_queue.sv apy_keymem_fv.sv --top apy_keymem_fv
~bank: prep -top apy_keymem_fv

[files]
rtl ../../../rtl
apy_ram_1rw_free.sv
apy_keymem_fv_owner.sv
apy_keymem_fv_requester.sv
apy_keymem_fv_setup.sv
apy_keymem_fv_invariants.sv
apy_keymem_fv_queue.sv
apy_keymem_fv.sv
apy_keymem_bank_fv.sv
