# M56: the extra iteration at source = SOURCES writes a request bit past the
# end of the vector, which elaboration drops, so the arbiter sees the same requests
[gold]
read_slang rtl/apy_pkg.sv rtl/apy_host_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv rtl/apy_fifo.sv rtl/apy_rr_arb.sv rtl/apy_dma_axi_addr.sv rtl/apy_rns_dma_rd.sv --top apy_rns_dma_rd
prep -top apy_rns_dma_rd
async2sync

[gate]
read_slang rtl/apy_pkg.sv rtl/apy_host_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv rtl/apy_fifo.sv rtl/apy_rr_arb.sv rtl/apy_dma_axi_addr.sv mutant/apy_rns_dma_rd.sv --top apy_rns_dma_rd
prep -top apy_rns_dma_rd
async2sync

[strategy simple]
use sat
depth 5
