rtl/apy_pkg.sv
rtl/apy_dma_pkg.sv
rtl/apy_fifo.sv
rtl/apy_rr_arb.sv
rtl/apy_ram_1r1w.sv
rtl/apy_page_addr.sv
rtl/apy_credit_tx.sv
rtl/apy_dma_axi_addr.sv
rtl/apy_dma_split.sv
rtl/apy_dma_cmd.sv
rtl/apy_dma_issue.sv
rtl/apy_dma_rd.sv
rtl/apy_dma_wr.sv
rtl/apy_dma_out.sv
rtl/apy_dma.sv
dv/bind/apy_dma_sva.sv
dv/bind/apy_dma_cmd_sva.sv
dv/unit/dma/tb_dma.sv
