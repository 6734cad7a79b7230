[tasks]
exec
bank
twiddle
mover
core

[options]
mode prove
timeout 1200

[engines]
# Latch correspondence first merges the flop pairs that are plainly equal, which leaves signal
# correspondence a model of about half the size
abc lcorr; scorr; pdr

[script]
# Units not named here are found by module name in rtl. Every unknown value, the macro read data
# and the multiplier products among them, is free and free per copy.
exec: read_slang -y rtl apy_mont_mul_free.sv apy_exec_ct_fv.sv --top apy_exec_ct_fv
bank: read_slang -y rtl apy_ram_1rw_free.sv apy_bank_ct_fv.sv --top apy_bank_ct_fv
twiddle: read_slang -y rtl apy_mont_mul_free.sv apy_ram_1r1w_free.sv apy_twiddle_ct_fv.sv --top apy_twiddle_ct_fv
mover: read_slang -y rtl apy_ram_1r1w_landing.sv apy_mover_ct_fv.sv --top apy_mover_ct_fv
core: read_slang -y rtl apy_exec_free.sv apy_twiddle_free.sv apy_mover_free.sv apy_ram_1r1w_free.sv apy_ram_1rw_free.sv apy_core_ct_pair.sv apy_core_ct_fv.sv --top apy_core_ct_fv
setundef -anyseq
exec: prep -top apy_exec_ct_fv
bank: prep -top apy_bank_ct_fv
twiddle: prep -top apy_twiddle_ct_fv
mover: prep -top apy_mover_ct_fv
core: prep -top apy_core_ct_fv
# both copies power up alike, so only the secret inputs and macro contents tell them apart
memory_map
zinit -all

[files]
rtl ../../../rtl
apy_mont_mul_free.sv
apy_ram_1r1w_free.sv
apy_ram_1rw_free.sv
apy_ram_1r1w_landing.sv
apy_exec_free.sv
apy_twiddle_free.sv
apy_mover_free.sv
apy_core_ct_pair.sv
apy_core_ct_fv.sv
apy_exec_ct_fv.sv
apy_bank_ct_fv.sv
apy_twiddle_ct_fv.sv
apy_mover_ct_fv.sv
