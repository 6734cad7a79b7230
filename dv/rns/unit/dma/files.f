rtl/apy_pkg.sv
rtl/apy_dma_pkg.sv
rtl/apy_rns_pkg.sv
rtl/apy_fifo.sv
rtl/apy_rr_arb.sv
rtl/apy_dma_axi_addr.sv
rtl/apy_rns_dma_rd.sv
rtl/apy_rns_dma_wr.sv
rtl/apy_rns_dma.sv
dv/bind/apy_rns_dma_sva.sv
dv/bind/apy_rns_formal_sva.sv
dv/rns/unit/dma/tb_rns_dma.sv
