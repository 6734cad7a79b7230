# M38: ctl_done_q rises only in the cycle after a B response, which also loads
# ctl_error_q, and the DMA pushes the flag into its result FIFO only with that
# pulse. The FIFO is built from flops so that its contents are compared. Both
# done flops stay out of matching, and the flops of the partitions that hold
# them start from their reset values, the FIFO entries from zero.
[gold]
read_slang rtl/apy_pkg.sv rtl/apy_host_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv rtl/apy_fifo.sv rtl/apy_rr_arb.sv rtl/apy_dma_axi_addr.sv rtl/apy_rns_dma_wr.sv M38.sv --top apy_rns_dma_wr_done
prep -flatten -top apy_rns_dma_wr_done
memory_map c:u_done.entries_q
setattr -set init 2'b00 w:u_done.write_ptr_q
setattr -set init 3'b000 w:u_done.count_q
setattr -set init 1'b0 w:u_done.entries_q*
setattr -set init 1'b0 w:u_wr.ctl_done_q w:u_wr.ctl_error_q
async2sync

[gate]
read_slang rtl/apy_pkg.sv rtl/apy_host_pkg.sv rtl/apy_dma_pkg.sv rtl/apy_rns_pkg.sv rtl/apy_fifo.sv rtl/apy_rr_arb.sv rtl/apy_dma_axi_addr.sv mutant/apy_rns_dma_wr.sv M38.sv --top apy_rns_dma_wr_done
prep -flatten -top apy_rns_dma_wr_done
memory_map c:u_done.entries_q
setattr -set init 2'b00 w:u_done.write_ptr_q
setattr -set init 3'b000 w:u_done.count_q
setattr -set init 1'b0 w:u_done.entries_q*
setattr -set init 1'b0 w:u_wr.ctl_done_q
setattr -set init 1'b1 w:u_wr.ctl_error_q
async2sync

[match *]
gold-nomatch u_wr.ctl_done_q
gold-nomatch u_wr.ctl_error_q
gold-nomatch u_wr.wr_ctl_done_*
gold-nomatch wr_ctl_done_*
gold-nomatch u_done.push_*
gate-nomatch u_wr.ctl_done_q
gate-nomatch u_wr.ctl_error_q
gate-nomatch u_wr.wr_ctl_done_*
gate-nomatch wr_ctl_done_*
gate-nomatch u_done.push_*

[strategy sat]
use sat
depth 5
noapply apy_rns_dma_wr_done.u_done.entries_q.0
noapply apy_rns_dma_wr_done.u_done.entries_q.1
noapply apy_rns_dma_wr_done.u_done.entries_q.2
noapply apy_rns_dma_wr_done.u_done.entries_q.3
noapply apy_rns_dma_wr_done.u_done.count_q
noapply apy_rns_dma_wr_done.u_done.write_ptr_q

[strategy pdr]
use sby
engine abc pdr
xprop off
pin apy_rns_dma_wr_done.u_done.entries_q.0
pin apy_rns_dma_wr_done.u_done.entries_q.1
pin apy_rns_dma_wr_done.u_done.entries_q.2
pin apy_rns_dma_wr_done.u_done.entries_q.3
pin apy_rns_dma_wr_done.u_done.count_q
pin apy_rns_dma_wr_done.u_done.write_ptr_q
