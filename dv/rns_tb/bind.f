dv/bind/apy_rns_stores_sva.sv
