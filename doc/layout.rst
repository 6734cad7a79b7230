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
     - 6,465
   * - sequencer
     - ``apy_seq``
     - default
     - 11,643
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
     - 18,631
   * - lane
     - ``apy_lane``
     - default
     - 15,387
   * - dispatcher
     - ``apy_dispatch``
     - CORES = 8
     - 19,752
   * - key bank, 2 RAM macros
     - ``apy_keymem_bank``
     - default
     - 23,346
   * - compute pipeline and address generators
     - ``apy_exec``
     - LANES = 1
     - 26,434
   * - twiddle store
     - ``apy_twiddle``
     - LANES = 1
     - 44,139
   * - DMA command queue
     - ``apy_dma_cmd``
     - CORES = 8
     - 7,106
   * - DMA issue stage
     - ``apy_dma_issue``
     - CORES = 8
     - 22,081
   * - DMA read path
     - ``apy_dma_rd``
     - CORES = 8
     - 8,576
   * - DMA write path
     - ``apy_dma_wr``
     - CORES = 8
     - 18,576
   * - DMA network port
     - ``apy_dma_out``
     - CORES = 8
     - 10,381
   * - network request plane
     - ``apy_noc_plane``
     - as in ``apy_noc`` at CORES = 1 (2 inputs, 17 outputs)
     - 26,698
   * - network response plane
     - ``apy_noc_plane``
     - as in ``apy_noc`` at CORES = 1 (17 inputs, 2 outputs)
     - 86,558

The whole DMA is 48,316 cells even at CORES = 1, so its five units are laid
out alone at the default eight cores. The network is 109,015 cells at
CORES = 1, and its request plane is laid out alone at that size. The compute
pipeline is 47,682 cells at LANES = 2, so we lay it out at LANES = 1, the
bring-up size that the architecture allows.

The twiddle store keeps its two seed tables in flops and holds one multiplier
per lane. Each table is exactly 4,096 bits, the RAM wrapper's threshold, so
it stays in flops. At LANES = 1, the bring-up size, the store is still 44,139
cells (55,948 at LANES = 2), because the seed tables hold most of its 10,361
registers.

Two blocks are therefore laid out whole past 40,000 cells. The response plane
has an input for every key bank and core, so it has 17 inputs at any size,
and its crossbar is logic of the plane itself, with no smaller unit to lay
out alone. The twiddle store is laid out at LANES = 1, its smallest size.
``PNR_WHOLE`` in ``syn/blocks.mk`` names both, and the table reports them as
"pass, whole" when they meet every other check.

How a block is laid out
-----------------------

Synthesis builds each block at the slow corner with the cells that the
layout flow allows, and keeps every register in its own polarity so that the
proof can pair the netlist with the RTL. Arrays over 4,096 bits must sit in
RAM macros, because synthesis builds nothing larger from flops. The netlist
then goes through the stock flow with the settings of ``syn/config.mk``.
Four scripts hook into the flow:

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
   * - ``syn/pin_access.tcl``
     - before global routing
     - blocks M5 over the pin column of each register-file macro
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

The register-file macro (``fakeregfile_128x64``) needs the third hook. Its
abstract has all 210 signal pins on M4 along one edge, each a 24 nm square at
a pitch of 0.144 um, and its own M4 supply rails start 24 nm inside the pins.
Left to itself, the router reaches most of these pins with a via from M5.
The via's M4 enclosure is 46 nm long, wider than the pin, so the router pads
it to the minimum area, and the pad reaches 68 nm into the macro, across the
start of a rail or up to the macro's obstruction. The hook blocks M5 over the
column of connected pins, clock pins included, and 48 nm beyond it on every
side. The router then reaches every pin with an M4 wire from outside the
macro, which needs no pad. The key bank's 256 x 256 RAM routes clean without
it.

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
slacks in ps. The key port's RTL changed during the run, so it was laid out
again alone (``make pnr PNR_BLOCKS=apy_keyport``) and its row is from that
run. The twiddle store's row is from a run of that block alone at LANES = 1,
and the host registers' row from a run after the version field changed
(``make pnr-block PNR_BLOCK=apy_twiddle`` and ``PNR_BLOCK=apy_host_regs``). The routed cells column counts the routed block without fill, taps and
macros, hold buffers included. The layout column is the time of the
flow alone in minutes, without synthesis and the proof. The whole run took
18 minutes on three cores.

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
     - layout min
     - result
   * - ``apy_host_regs``
     - 6,465
     - 9,384
     - 1101.2
     - 80.3
     - 1301.6
     - 37.0
     - 0
     - 0
     - equal
     - 0.6
     - pass
   * - ``apy_seq``
     - 11,643
     - 18,068
     - 624.7
     - 54.2
     - 1361.5
     - 23.0
     - 0
     - 0
     - equal
     - 0.6
     - pass
   * - ``apy_spad``
     - 3,841
     - 22,161
     - 914.9
     - 56.8
     - 1237.7
     - 39.8
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_mover``
     - 13,133
     - 23,549
     - 985.0
     - 58.3
     - 1522.5
     - 23.3
     - 0
     - 0
     - equal
     - 0.9
     - pass
   * - ``apy_keyport``
     - 18,631
     - 25,273
     - 1405.6
     - 50.3
     - 1730.5
     - 22.1
     - 0
     - 0
     - equal
     - 0.8
     - pass
   * - ``apy_lane``
     - 15,387
     - 16,613
     - 831.9
     - 76.7
     - 1450.2
     - 35.1
     - 0
     - 0
     - equal
     - 0.6
     - pass
   * - ``apy_exec``
     - 26,434
     - 30,486
     - 1191.8
     - 54.6
     - 1741.8
     - 24.7
     - 0
     - 0
     - equal
     - 0.8
     - pass
   * - ``apy_twiddle``
     - 44,139
     - 50,361
     - 1180.6
     - 77.0
     - 1639.6
     - 34.1
     - 0
     - 0
     - equal
     - 0.9
     - pass, whole
   * - ``apy_dma_cmd``
     - 7,106
     - 10,034
     - 525.2
     - 78.0
     - 1030.0
     - 34.2
     - 0
     - 0
     - equal
     - 0.6
     - pass
   * - ``apy_dma_issue``
     - 22,081
     - 30,545
     - 502.6
     - 64.6
     - 1058.1
     - 23.2
     - 0
     - 0
     - equal
     - 0.8
     - pass
   * - ``apy_dma_rd``
     - 8,576
     - 16,330
     - 595.5
     - 75.8
     - 1070.5
     - 16.6
     - 0
     - 0
     - equal
     - 0.7
     - pass
   * - ``apy_dma_wr``
     - 18,576
     - 27,224
     - 308.5
     - 75.2
     - 932.5
     - 18.0
     - 0
     - 0
     - equal
     - 0.9
     - pass
   * - ``apy_dma_out``
     - 10,381
     - 15,313
     - 977.1
     - 65.2
     - 1247.2
     - 30.6
     - 0
     - 0
     - equal
     - 0.7
     - pass
   * - network request plane
     - 26,698
     - 41,566
     - 948.0
     - 75.6
     - 1506.8
     - 34.4
     - 0
     - 0
     - equal
     - 1.1
     - pass
   * - network response plane
     - 86,558
     - 164,112
     - 575.4
     - 79.8
     - 1335.9
     - 36.7
     - 0
     - 0
     - equal
     - 2.0
     - pass, whole
   * - ``apy_keymem_bank``
     - 23,346
     - 28,974
     - 1004.9
     - 74.2
     - 1537.0
     - 19.1
     - 0
     - 0
     - equal
     - 0.8
     - pass
   * - ``apy_dispatch``
     - 19,752
     - 30,811
     - 733.6
     - 72.8
     - 1160.3
     - 33.2
     - 0
     - 0
     - equal
     - 0.9
     - pass

Every block routes every net with no router violation, meets setup and hold
at both corners and is proved equal to its RTL. All seventeen blocks pass,
the response plane and the twiddle store laid out whole past 40,000 cells.

The four blocks that hold the register file (the scratchpad, the mover and
the DMA's read and write paths) route clean with the pin-access hook. Before
it, ``make pnr`` left 8,113, 453, 224 and 880 violations in them, and in the
mover every one lay within 1 um of a pin edge. They were the minimum-area
pads of vias dropped onto the pins, or the vias' own enclosures, against a
rail or the macro's obstruction. A wider halo (5 and 10 um), a lower utilization
(15 to 25%), vias inside the pins and wires off the tracks had been tried on
one or two of these blocks, and none cleared them.

Layout adds many cells to each block. Most of them are hold buffers on input
paths, because the inputs' minimum delay of 20 ps is measured against the
ideal clock while the registers see it 250 to 300 ps later. The response
plane, with 5,831 port bits, doubles.

``make gate`` passed both runs in 58 s, synthesis of 657,516 cells included.

Not run
-------

Layout of the full design, of a whole core and of the top level was not
run, and neither was a DRC or LVS deck beyond the router's own check.
