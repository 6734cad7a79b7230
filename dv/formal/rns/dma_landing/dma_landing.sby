[tasks]
landing
landing_small
bounded
cover

[options]
landing: mode prove
landing_small: mode prove
bounded: mode bmc
bounded: depth 20
cover: mode cover
cover: depth 24
timeout 1200

[engines]
landing: abc pdr
landing_small: abc pdr
bounded: smtbmc yices
cover: smtbmc yices

[script]
# units not named here are found by module name in rtl
landing: read_slang -y rtl rtl/apy_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv apy_rns_dma_landing_fv.sv --top apy_rns_dma_landing_fv
cover: read_slang -y rtl rtl/apy_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv apy_rns_dma_landing_fv.sv --top apy_rns_dma_landing_fv
landing_small: read_slang -y rtl rtl/apy_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv apy_rns_dma_landing_fv.sv --top apy_rns_dma_landing_fv -G BURSTS=2
bounded: read_slang -y rtl rtl/apy_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv apy_rns_dma_landing_fv.sv --top apy_rns_dma_landing_fv -G BURSTS=2
prep -top apy_rns_dma_landing_fv

[files]
rtl ../../../../rtl
apy_rns_dma_landing_fv.sv
