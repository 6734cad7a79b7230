# Blocks laid out one at a time, at or under 40,000 cells where they can be
#
# A block past the limit at the default size is built at the smallest shipped
# CORES or LANES, or else as its own units. The compute pipeline is past the
# limit at LANES = 2 and is built at LANES = 1, the bring-up size. The DMA
# goes unit by unit at eight cores. Each plane of the network is built at one
# core, the size that the network takes at CORES = 1. A block's top module is
# its own name unless PNR_TOP_<block> names another.

PNR_BLOCKS = apy_host_regs apy_seq apy_spad apy_mover apy_keyport apy_lane \
             apy_exec apy_twiddle apy_dma_cmd apy_dma_issue apy_dma_rd apy_dma_wr \
             apy_dma_out apy_noc_request apy_noc_response apy_keymem_bank apy_dispatch

PNR_PARAMS_apy_host_regs   = CORES 8 LANES 4
PNR_PARAMS_apy_dispatch    = CORES 8
PNR_PARAMS_apy_exec        = LANES 1
PNR_PARAMS_apy_twiddle     = LANES 1
PNR_PARAMS_apy_dma_cmd     = CORES 8
PNR_PARAMS_apy_dma_issue   = CORES 8
PNR_PARAMS_apy_dma_rd      = CORES 8
PNR_PARAMS_apy_dma_wr      = CORES 8
PNR_PARAMS_apy_dma_out     = CORES 8

PNR_TOP_apy_noc_request    = apy_noc_plane
PNR_PARAMS_apy_noc_request = INPUTS 2 OUTPUTS 17 LOW_OUTPUTS 16 LOW_DEPTH 4 HIGH_DEPTH 32
PNR_TOP_apy_noc_response   = apy_noc_plane
PNR_PARAMS_apy_noc_response = INPUTS 17 OUTPUTS 2 LOW_OUTPUTS 1 LOW_DEPTH 8 HIGH_DEPTH 8

# Laid out whole past 40,000 cells
# The response plane has an input for every key bank and core, so it has 17
# inputs at any size, and its crossbar is logic of the plane itself with no
# smaller unit to lay out alone. The twiddle store is 44,000 cells even at
# LANES = 1, because its two seed tables of exactly 4,096 bits each stay in
# flops below the RAM wrapper's macro threshold.
PNR_WHOLE = apy_noc_response apy_twiddle

# Floorplans of their own
# These blocks have more port bits than a die at 40% utilization has pin
# places along its edge (about one every 0.1 um), so their dies are larger.
PNR_UTILIZATION_apy_dispatch    = 25
PNR_UTILIZATION_apy_dma_cmd     = 30
PNR_UTILIZATION_apy_noc_request = 18

# Apiary-RNS at MACS = 16
# Every RNS block is read from rtl/rns.f. The MAC array is past the limit at
# every shipped MACS, so one lane is laid out alone and the array around its
# lanes as a block of its own, with the lanes' pins as its ports.
PNR_RNS_BLOCKS = apy_rns_ctrl apy_rns_lane apy_rns_mac apy_rns_dma apy_rns_table apy_rns_tile \
                 apy_rns_keyfifo apy_rns_obuf apy_rns_host_regs

PNR_BLOCKS += $(PNR_RNS_BLOCKS)

$(foreach block,$(PNR_RNS_BLOCKS),$(eval PNR_FILES_$(block) = rtl/rns.f))

PNR_PARAMS_apy_rns_lane      = WIDTH 32 GROUPS 4
PNR_PARAMS_apy_rns_mac       = MACS 16
PNR_BOXES_apy_rns_mac        = apy_rns_lane
PNR_PARAMS_apy_rns_tile      = MACS 16
PNR_PARAMS_apy_rns_keyfifo   = MACS 16
PNR_PARAMS_apy_rns_obuf      = MACS 16

# The host registers as apy_rns_top sets them: one core of one lane, no
# contexts, and the RNS identity and configuration words in decimal (0x41505253
# and 0x10080010, version 0x10 with eight rings and MACS = 16), since a quote
# of a sized number would not pass the shell
PNR_TOP_apy_rns_host_regs    = apy_host_regs
PNR_PARAMS_apy_rns_host_regs = CORES 1 LANES 1 ID_WORD 1095782995 CONFIG_WORD 268959760 CONTEXTS 0

# The MAC array's die is sized for its pins: 2,400 port bits of its own and
# about 1,800 more at the lanes' pins
PNR_UTILIZATION_apy_rns_mac  = 8

# Control unit and DMA together, outside PNR_BLOCKS
# Each unit above is timed alone against the port budgets, so a path from one
# into the other is never timed whole. This block holds both, with the other
# units as boxes, to time the paths between them (make pnr-block
# PNR_BLOCK=apy_rns_ctrl_dma). It is 43,000 cells, past the limit.
PNR_TOP_apy_rns_ctrl_dma         = apy_rns_top
PNR_FILES_apy_rns_ctrl_dma       = rtl/rns.f
PNR_PARAMS_apy_rns_ctrl_dma      = MACS 16
PNR_BOXES_apy_rns_ctrl_dma       = apy_host_regs apy_rns_mac apy_rns_table apy_rns_tile apy_rns_keyfifo apy_rns_obuf
PNR_UTILIZATION_apy_rns_ctrl_dma = 10
PNR_WHOLE += apy_rns_ctrl_dma

# Apiary-Mask at LANES = 2
# Every Mask block is read from rtl/msk.f. The block's own units are laid out
# alone, each masked lane with its engine lanes and cross unit as boxes. The
# engine's units appear where the Mask block gives them parameters that the
# engine's own list does not lay out (a masked sequencer, a two-share compute
# pipeline, a target port 272 entries deep). The scratchpad and the engine
# lane take their engine defaults and are not repeated here.
PNR_MSK_BLOCKS = apy_msk_dma_wr apy_msk_cross apy_msk_twiddle apy_msk_mont_mul apy_msk_exec \
                 apy_msk_dma_rd apy_msk_ctrl apy_msk_mover apy_msk_seq apy_msk_mask apy_msk_reduce \
                 apy_msk_host_regs apy_msk_lane apy_msk_dma apy_msk_core

PNR_BLOCKS += $(PNR_MSK_BLOCKS)

$(foreach block,$(PNR_MSK_BLOCKS),$(eval PNR_FILES_$(block) = rtl/msk.f))

PNR_BOXES_apy_msk_lane     = apy_lane apy_msk_cross
PNR_BOXES_apy_msk_dma      = apy_msk_dma_rd apy_msk_dma_wr
# The read half's landing count is as wide as apy_msk_dma makes it for a
# target port of 272 entries
PNR_PARAMS_apy_msk_dma_rd  = LAND_W 9
PNR_PARAMS_apy_msk_core    = LANES 2
PNR_BOXES_apy_msk_core     = apy_seq apy_exec apy_spad apy_twiddle apy_mover apy_msk_lane
# The core's and the DMA's own logic is small, and every wire between their
# units is a port bit of the block (8,098 and 4,602 pins), so their dies are
# sized for their pins
PNR_UTILIZATION_apy_msk_core = 0.6
PNR_UTILIZATION_apy_msk_dma  = 3

# The mask unit with its four streams is just past the limit, so the four
# reductions are boxes and one is laid out alone.
PNR_PARAMS_apy_msk_mask    = LANES 2
PNR_BOXES_apy_msk_mask     = apy_msk_reduce

# Engine units at the Mask block's parameters
PNR_TOP_apy_msk_seq        = apy_seq
PNR_PARAMS_apy_msk_seq     = MASKED 1
PNR_TOP_apy_msk_exec       = apy_exec
PNR_PARAMS_apy_msk_exec    = LANES 2 SHARES 2 LANE_STAGES 11 LANE_LEAD 4
PNR_TOP_apy_msk_mover      = apy_mover
PNR_PARAMS_apy_msk_mover   = RX_DEPTH 272

# The twiddle store at LANES = 2 is 56,000 cells, so its two multipliers are
# boxes and one multiplier is laid out alone.
PNR_TOP_apy_msk_twiddle    = apy_twiddle
PNR_PARAMS_apy_msk_twiddle = LANES 2
PNR_BOXES_apy_msk_twiddle  = apy_mont_mul
PNR_TOP_apy_msk_mont_mul   = apy_mont_mul

# The host registers as apy_msk_top sets them: one core of two lanes, no
# contexts, the mask registers, and the Mask identity and configuration words
# in decimal (0x41504d4b and 0x01080002, version 0x01 with eight rings and
# two lanes)
PNR_TOP_apy_msk_host_regs    = apy_host_regs
PNR_PARAMS_apy_msk_host_regs = CORES 1 LANES 2 ID_WORD 1095781707 CONFIG_WORD 17301506 CONTEXTS 0 MASK_REGS 1

# Sequencer and DMA together, outside PNR_BLOCKS
# The command path from the sequencer's queue through the DMA's share address
# into the write half has the least slack of the whole block in synthesis, and
# the blocks above time it in halves. This block holds the sequencer, the core
# and DMA glue and the write half, with every other unit as a box (make
# pnr-block PNR_BLOCK=apy_msk_seq_dma). It is 52,490 cells, past the limit.
PNR_TOP_apy_msk_seq_dma         = apy_msk_top
PNR_FILES_apy_msk_seq_dma       = rtl/msk.f
PNR_PARAMS_apy_msk_seq_dma      = LANES 2
PNR_BOXES_apy_msk_seq_dma       = apy_host_regs apy_msk_ctrl apy_msk_mask apy_msk_dma_rd apy_exec apy_spad \
                                  apy_twiddle apy_mover apy_msk_lane
PNR_UTILIZATION_apy_msk_seq_dma = 5
PNR_WHOLE += apy_msk_seq_dma
