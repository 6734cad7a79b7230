-f rtl/msk.f
dv/bind/apy_msk_dma_sva.sv
dv/bind/apy_msk_dma_ct_sva.sv
dv/msk/unit/dma/tb_msk_dma.sv
