# Blocks laid out one at a time, each at or under 40,000 cells
#
# A block that passes the limit at the default size is built at the smallest
# shipped CORES or LANES. The cell counts are those of synthesis at these
# parameters.

PNR_BLOCKS = apy_host_regs apy_seq apy_spad apy_mover apy_keyport apy_lane \
             apy_dispatch apy_keymem_bank apy_exec apy_twiddle apy_dma apy_noc

PNR_PARAMS_apy_host_regs   = CORES 8 LANES 4
PNR_PARAMS_apy_seq         =
PNR_PARAMS_apy_spad        =
PNR_PARAMS_apy_mover       =
PNR_PARAMS_apy_keyport     =
PNR_PARAMS_apy_lane        =
PNR_PARAMS_apy_dispatch    = CORES 8
PNR_PARAMS_apy_keymem_bank =
PNR_PARAMS_apy_exec        = LANES 2
PNR_PARAMS_apy_twiddle     = LANES 2
PNR_PARAMS_apy_dma         = CORES 1
PNR_PARAMS_apy_noc         = CORES 1
