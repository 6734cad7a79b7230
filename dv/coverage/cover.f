dv/bind/apy_cover.sv
dv/bind/apy_cover_dispatch.sv
dv/bind/apy_cover_noc.sv
dv/bind/apy_cover_dma.sv
dv/bind/apy_cover_split.sv
