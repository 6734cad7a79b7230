dv/bind/apy_rns_stores_sva.sv
dv/bind/apy_rns_ctrl_sva.sv
dv/bind/apy_rns_dma_sva.sv
dv/bind/apy_rns_mac_sva.sv
dv/bind/apy_rns_lane_sva.sv
dv/bind/apy_rns_formal_sva.sv
dv/bind/apy_rns_cover.sv
dv/bind/apy_rst_sync_sva.sv
