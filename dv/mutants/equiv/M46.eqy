# M46: land_table_last_s1 is read only with land_done_s1, and every route FIFO
# pop that raises land_done_s1 also loads land_table_last_s1. The two flops and
# the pop stay out of matching, so one partition holds them, and they start from
# their own reset values. rd_land_done is the same flop under its port name. The
# DMA leaves it unconnected, so its port is dropped here.
[gold]
read_slang rtl/apy_pkg.sv rtl/apy_host_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv rtl/apy_fifo.sv rtl/apy_rr_arb.sv rtl/apy_dma_axi_addr.sv rtl/apy_rns_dma_rd.sv --top apy_rns_dma_rd
prep -top apy_rns_dma_rd
delete -output w:rd_land_done
setattr -set init 1'b0 w:land_done_s1 w:land_table_last_s1
async2sync

[gate]
read_slang rtl/apy_pkg.sv rtl/apy_host_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv rtl/apy_fifo.sv rtl/apy_rr_arb.sv rtl/apy_dma_axi_addr.sv mutant/apy_rns_dma_rd.sv --top apy_rns_dma_rd
prep -top apy_rns_dma_rd
delete -output w:rd_land_done
setattr -set init 1'b0 w:land_done_s1
setattr -set init 1'b1 w:land_table_last_s1
async2sync

[match *]
gold-nomatch land_done_s1
gold-nomatch land_table_last_s1
gate-nomatch land_done_s1
gate-nomatch land_table_last_s1
gold-nomatch rd_land_done
gate-nomatch rd_land_done
gold-nomatch route_pop
gate-nomatch route_pop
gold-nomatch u_route.pop_ready
gate-nomatch u_route.pop_ready

[strategy sat]
use sat
depth 5
noapply apy_rns_dma_rd.dma_ctrl_table_done_valid

[strategy pdr]
use sby
engine abc pdr
xprop off
pin apy_rns_dma_rd.dma_ctrl_table_done_valid
