Layout
======

The default build is about 2.1 million cells besides its RAM macros, far more
than one layout run can take, so we lay the design out block by block. Every
block uses the same flow configuration (``syn/config.mk``) and the same
constraints (``syn/apy.sdc``) on ASAP7, one clock at 400 MHz, timed at the
slow (WC) and fast (BC) corners. A block stays at or under 40,000 cells as
synthesis counts them. A block that is larger at the default size is built at
the smallest shipped CORES or LANES, or else as its own units. The list and
the parameters are kept in ``syn/blocks.mk``.

``make pnr`` takes every block in turn through synthesis, placement, clock
tree, routing and the final report, and proves each routed netlist equal to
its RTL. It then prints one table of all blocks and fails if any block fails.
A block passes when every net is routed, the router leaves no DRC violation,
setup and hold slack are non-negative at both corners on extracted
parasitics, every reset pin is timed, and the proof passes. ``make equiv``
runs the proofs again on what the last layout left. The tools behind these
targets are described in ``tools/README.rst``.

Blocks
------

.. list-table::
   :header-rows: 1

   * - block
     - top module
     - parameters
     - synthesis cells
   * - host registers
     - ``apy_host_regs``
     - CORES = 8, LANES = 4
     - 6,449
   * - sequencer
     - ``apy_seq``
     - default
     - 11,778
   * - scratchpad, 48 register-file macros
     - ``apy_spad``
     - default
     - 3,841
   * - mover, 5 register-file macros
     - ``apy_mover``
     - default
     - 13,133
   * - key port
     - ``apy_keyport``
     - default
     - 18,149
   * - lane
     - ``apy_lane``
     - default
     - 11,030
   * - dispatcher
     - ``apy_dispatch``
     - CORES = 8
     - 17,855
   * - key bank, 2 RAM macros
     - ``apy_keymem_bank``
     - default
     - 21,810
   * - compute pipeline and address generators
     - ``apy_exec``
     - LANES = 2
     - 38,872
   * - twiddle store
     - ``apy_twiddle``
     - LANES = 2
     - 48,240
   * - DMA command queue
     - ``apy_dma_cmd``
     - CORES = 8
     - 7,092
   * - DMA issue stage
     - ``apy_dma_issue``
     - CORES = 8
     - 19,927
   * - DMA read path
     - ``apy_dma_rd``
     - CORES = 8
     - 7,867
   * - DMA write path
     - ``apy_dma_wr``
     - CORES = 8
     - 18,402
   * - DMA network port
     - ``apy_dma_out``
     - CORES = 8
     - 10,382
   * - network request plane
     - ``apy_noc_plane``
     - as in ``apy_noc`` at CORES = 1 (2 inputs, 17 outputs)
     - 26,170
   * - network response plane
     - ``apy_noc_plane``
     - as in ``apy_noc`` at CORES = 1 (17 inputs, 2 outputs)
     - 86,228

The whole DMA is 48,316 cells even at CORES = 1, so its five units are laid
out alone at the default eight cores. The network is 109,015 cells at
CORES = 1. Its request plane is laid out alone at that size. The response
plane has an input for every key bank and core, so it is never smaller than
17 inputs, and the twiddle store holds one multiplier per lane at LANES = 2
at least. Both stay past the limit at their smallest size. They are laid out
at that size for their figures, and the table marks them.

How a block is laid out
-----------------------

Synthesis builds each block at the slow corner with the cells that the
layout flow allows, and keeps every register in its own polarity so that the
proof can pair the netlist with the RTL. Arrays over 4,096 bits must sit in
RAM macros, because synthesis builds nothing larger from flops. The netlist
then goes through the stock flow with the settings of ``syn/config.mk``.
Three scripts hook into the flow:

.. list-table::
   :header-rows: 1

   * - script
     - runs
     - what it does
   * - ``syn/time_reset.tcl``
     - before the clock tree
     - times the reset pins
   * - ``syn/repair_hold.tcl``
     - after the clock tree
     - repairs hold with no cap on the buffer count
   * - ``syn/signoff.tcl``
     - after the final report
     - writes ``signoff.txt``

Until placement the synchronized reset is one unbuffered net, so the
constraints leave the recovery and removal checks out while
``APY_TIME_RESET`` is 0. Placement buffers that net, and the first hook sets
``APY_TIME_RESET`` to 1 and takes the exception back. From the clock tree on,
every reset pin is timed. Set and clear pins that a tie cell holds off have
nothing to time and are not counted.

Every input carries a minimum delay of 20 ps against the ideal clock, while
the clock tree reaches the registers some 250 to 300 ps late. Each input path
therefore needs that much delay in hold buffers. The flow's own hold repair
stops at a fifth of the cell count, which the scratchpad passes on its macro
pins, so the second hook repairs the rest. The port budgets stay as the
constraints give them.

The last hook writes the figures that ``syn/pnr_table.py`` reads: the cells
without fill, taps and macros, the macros, the signal nets that have two or
more pins and no wire, the router's violations from ``5_route_drc.rpt``, the
timed reset pins, and the worst setup and hold slack at each corner. Where
extraction stops at shorts, the flow ends before that hook, and
``syn/report_routed.tcl`` writes the same figures on parasitics estimated
from the global route. The table marks them, and the block fails.

For example, ``make pnr PNR_BLOCKS=apy_lane`` lays out the lane alone, and
``make pnr-table`` prints the table again from the reports in ``build/pnr``.
Each block's flow folders are in ``build/pnr/<block>``, with the worst paths
of each corner in ``reports/asap7/<block>/base/signoff_*.rpt``.

Equivalence
-----------

The routed netlist of each block (``6_final.v``) is proved against a
reference read from the RTL with the same parameters, with the synthesis
stages as hints. Registers may be merged or moved, and the netlist may power
up in any state that the RTL can reach after reset. Where the RTL assigns
``x``, the proof lets that bit take any value. Only a proof that completes
counts as a pass.

Gate level
----------

``make gate`` synthesizes the whole design flat at CORES = 1 and LANES = 2
and simulates the netlist with the kit's cell models and our own models of
the RAM macros, with no timing. The wrapper ``dv/gate/apy_top.sv`` gives the
netlist the RTL's name and parameters, so the top-level testbench runs
unchanged. Two runs make up the target:

.. list-table::
   :header-rows: 1

   * - run
     - check
   * - ``job_n64`` from the reference model's vectors
     - every host write and completion as in the RTL run
   * - ``tb_gate_reset``
     - every flop starts unknown, and from the eighth reset cycle on, and for
       64 cycles after reset, every valid, ready and irq output and
       ``m_axi_bready`` and ``m_axi_rready`` are known

Results
-------

The table is the output of ``make pnr`` on the tree of this commit, with
slacks in ps. The cells column counts the routed block without fill, taps
and macros, hold buffers included. The whole run took 20 minutes on three
cores.

.. list-table::
   :header-rows: 1

   * - block
     - synthesis cells
     - routed cells
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - proof
     - result
   * - ``apy_host_regs``
     - 6,449
     - 9,363
     - 1194.3
     - 87.4
     - 1354.1
     - 39.5
     - 0
     - 0
     - equal
     - pass
   * - ``apy_seq``
     - 11,778
     - 18,308
     - 647.8
     - 59.7
     - 1370.4
     - 26.9
     - 0
     - 0
     - equal
     - pass
   * - ``apy_spad``
     - 3,841
     - 22,110
     - 946.7
     - 48.8
     - 1220.1
     - 20.9
     - 8,113
     - 0
     - equal
     - fail (DRC)
   * - ``apy_mover``
     - 13,133
     - 23,523
     - 999.3
     - 57.0
     - 1534.7
     - 18.9
     - 453
     - 0
     - equal
     - fail (DRC)
   * - ``apy_keyport``
     - 18,149
     - 25,748
     - 1271.5
     - 56.2
     - 1666.6
     - 23.3
     - 0
     - 0
     - equal
     - pass
   * - ``apy_lane``
     - 11,030
     - 12,620
     - 53.5
     - 76.7
     - 1061.1
     - 32.0
     - 0
     - 0
     - equal
     - pass
   * - ``apy_dispatch``
     - 17,855
     - 28,761
     - 664.5
     - 75.6
     - 1224.3
     - 34.2
     - 0
     - 0
     - equal
     - pass
   * - ``apy_keymem_bank``
     - 21,810
     - 28,195
     - 695.6
     - 74.4
     - 1373.5
     - 18.0
     - 0
     - 0
     - equal
     - pass
   * - ``apy_exec``
     - 38,872
     - 45,318
     - 186.1
     - 52.3
     - 1376.4
     - 22.3
     - 0
     - 0
     - equal
     - pass
   * - ``apy_twiddle``
     - 48,240
     - 55,576
     - 382.0
     - 73.0
     - 1391.4
     - 34.4
     - 0
     - 0
     - equal
     - fail (over 40,000 cells)
   * - ``apy_dma_cmd``
     - 7,092
     - 9,943
     - 391.8
     - 79.1
     - 962.1
     - 33.5
     - 0
     - 0
     - equal
     - pass
   * - ``apy_dma_issue``
     - 19,927
     - 28,069
     - 348.2
     - 66.6
     - 956.8
     - 28.0
     - 0
     - 0
     - equal
     - pass
   * - ``apy_dma_rd``
     - 7,867
     - 14,464
     - 363.1
     - 74.0
     - 963.2
     - 19.4
     - 224
     - 0
     - equal
     - fail (DRC)
   * - ``apy_dma_wr``
     - 18,402
     - 28,154
     - 362.4
     - 72.9
     - 944.9
     - 21.5
     - 880
     - 0
     - equal
     - fail (DRC)
   * - ``apy_dma_out``
     - 10,382
     - 14,703
     - 1054.6
     - 59.4
     - 1287.1
     - 26.9
     - 0
     - 0
     - equal
     - pass
   * - network request plane
     - 26,170
     - 41,098
     - 763.0
     - 83.5
     - 1420.7
     - 38.5
     - 0
     - 0
     - equal
     - pass
   * - network response plane
     - 86,228
     - 166,645
     - 387.7
     - 78.4
     - 1264.2
     - 35.8
     - 0
     - 0
     - equal
     - fail (over 40,000 cells)

Every block meets setup and hold at both corners, routes every net and is
proved equal to its RTL. Twelve blocks pass. Four fail on router violations
and two on their size.

The four blocks with router violations are those that hold the 128 x 64
register-file macro (``fakeregfile_128x64``): the scratchpad, the mover, and
the DMA's read and write paths. The key bank, whose macros are the 256 x 256
RAM, routes clean. In the mover every one of the 453 violations lies within
1 um of a macro's pin edge. The register file's abstract has all 210 signal
pins on M4 along that one edge, some only 0.048 um apart, and its own M4
supply rails start 0.024 um inside the pins. Of those pins, 52 lie in line
with a rail, and they collect 2.4 times as many violations per pin as the
others (end-of-line, spacing and shorts against VDD and VSS on M4, and
spacing on M5 where the pins crowd the channel). A wider halo (5 and
10 um), a lower utilization (15 to 25%), vias inside the pins and wires off
the tracks were each tried on one or two of these blocks, and none cleared
them. Extraction stops at the shorts, so the slacks of these four
blocks are on parasitics from the global route.

Layout adds many cells to each block. Most of them are hold buffers on input
paths, because the inputs' minimum delay of 20 ps is measured against the
ideal clock while the registers see it 250 to 300 ps later. The response
plane, with 5,831 port bits, doubles.

``make gate`` passed both runs in 54 s, synthesis of 638,677 cells included.

Not run
-------

Layout of the full design, of a whole core and of the top level was not
run, and neither was a DRC or LVS deck beyond the router's own check.
