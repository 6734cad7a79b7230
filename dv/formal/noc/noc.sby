[tasks]
credits
fifo
order
sent
route
packets
bound
cover

[options]
credits: mode prove
credits: depth 4
fifo: mode prove
order: mode prove
sent: mode prove
route: mode prove
packets: mode prove
bound: mode prove
cover: mode cover
cover: depth 16
timeout 1200

[engines]
credits: smtbmc yices
fifo: abc pdr
order: abc pdr
sent: abc pdr
route: abc pdr
packets: abc pdr
bound: abc pdr
cover: smtbmc yices

[script]
# units not named here are found by module name in rtl
credits: read_slang -D APY_FV_CHECK_CREDITS -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
order: read_slang -D APY_FV_CHECK_ORDER -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
sent: read_slang -D APY_FV_CHECK_SENT -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
route: read_slang -D APY_FV_CHECK_ROUTE -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
packets: read_slang -D APY_FV_CHECK_PACKETS -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
bound: read_slang -D APY_FV_CHECK_BOUND -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
cover: read_slang -y rtl apy_noc_plane_fv.sv --top apy_noc_plane_fv
fifo: read_slang -y rtl apy_fifo_fv.sv --top apy_fifo_fv
fifo: prep -top apy_fifo_fv
~fifo: prep -top apy_noc_plane_fv

[files]
rtl ../../../rtl
apy_noc_plane_fv.sv
apy_fifo_fv.sv
