[tasks]
dma
mac

[options]
mode prove
timeout 1200

[engines]
abc scorr; pdr

[script]
# Units not named here are found by module name in rtl. Every unknown value, RAM read data and
# partial products among them, is free and free per copy.
dma: read_slang -y rtl rtl/apy_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv apy_rns_dma_ct_fv.sv --top apy_rns_dma_ct_fv
mac: read_slang -y rtl rtl/apy_pkg.sv rtl/apy_rns_pkg.sv apy_ram_1r1w_free.sv apy_mul_half_free.sv apy_rns_mac_ct_fv.sv --top apy_rns_mac_ct_fv
setundef -anyseq
dma: prep -top apy_rns_dma_ct_fv
mac: prep -top apy_rns_mac_ct_fv
# both copies power up alike, so only the secret inputs and RAM contents tell them apart
memory_map
zinit -all

[files]
rtl ../../../../rtl
apy_ram_1r1w_free.sv
apy_mul_half_free.sv
apy_rns_dma_ct_fv.sv
apy_rns_mac_ct_fv.sv
