Layout
======

The engine's default build is about 2.1 million cells besides its RAM
macros, far more than one layout run can take, so we lay the design out block
by block. Every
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
     - 6,409
   * - sequencer
     - ``apy_seq``
     - default
     - 11,621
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
     - 15,389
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
     - 12,116
   * - twiddle store
     - ``apy_twiddle``
     - LANES = 1
     - 44,139
   * - DMA command queue
     - ``apy_dma_cmd``
     - CORES = 8
     - 8,508
   * - DMA issue stage
     - ``apy_dma_issue``
     - CORES = 8
     - 22,512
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
pipeline is laid out at LANES = 1, its smallest build, which the Mask block
ships; the engine's builds have two lanes or more.

The twiddle store keeps its two seed tables in flops and holds one multiplier
per lane. Each table is exactly 4,096 bits, the RAM wrapper's threshold, so
it stays in flops. At LANES = 1, the bring-up size, the store is still 44,139
cells (55,948 at LANES = 2), because the seed tables hold most of its 10,361
registers.

Two blocks are therefore laid out whole past 40,000 cells. The response plane
has an input for every key bank and core, so it has 17 inputs at any size,
and its crossbar is logic of the plane itself, with no smaller unit to lay
out alone. The twiddle store is laid out at LANES = 1, its smallest size.
``PNR_WHOLE`` in ``syn/blocks.mk`` names both (and the RNS control unit and
DMA laid out together, below), and the table reports them as "pass, whole"
when they meet every other check.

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

A block takes its reset at its ``rst_n`` port, which in the chip is driven
by the block's own copy of the reset synchronizer's last flop in the top.
Until placement that net is unbuffered, so the constraints leave the recovery
and removal checks out while ``APY_TIME_RESET`` is 0. Placement buffers the
net, and the first hook sets ``APY_TIME_RESET`` to 1 and takes the exception
back. From the clock tree on, every reset pin is timed from the port under
the input budget. Set and clear pins that a tie cell holds off have nothing
to time and are not counted. The two blocks that hold a top (the RNS control
unit with the DMA, and the Mask sequencer with the DMA) hold the reset
synchronizer as well. There the false path from ``rst_n`` into the
synchronizer stays after the hook, and every other reset pin is timed from
its copy of the synchronizer's last flop. ``make synth`` runs the same hook
after synthesis.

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
unchanged. The testbench's fault probe reads each sequencer's key and mover
inputs by name, which the flat netlist does not have, so the wrapper holds
those names at 0 and a gate-level run counts no fault meeting. Two runs make
up the target:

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

The three tables of this document are the output of one ``make pnr`` of
all 41 blocks on the tree of this commit, with slacks in ps. The blocks were
laid out in three streams of ``make pnr-block`` side by side, each flow on
three threads, on a machine shared with other jobs, and ``make pnr-table``
printed the table. The routed cells column counts the routed block without
fill, taps and macros, hold buffers included. The layout column is the time
of the flow alone in minutes, without synthesis and the proof.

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
     - 6,409
     - 9,345
     - 1176.2
     - 89.8
     - 1345.7
     - 42.7
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_seq``
     - 11,621
     - 17,160
     - 664.4
     - 57.6
     - 1376.1
     - 23.9
     - 0
     - 0
     - equal
     - 1.2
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
     - 3.1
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
     - 1.9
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
     - 1.3
     - pass
   * - ``apy_lane``
     - 15,389
     - 16,543
     - 905.7
     - 71.2
     - 1479.7
     - 33.4
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_exec``
     - 12,116
     - 16,303
     - 1454.1
     - 55.8
     - 1776.1
     - 24.3
     - 0
     - 0
     - equal
     - 1.4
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
     - 2.5
     - pass, whole
   * - ``apy_dma_cmd``
     - 8,508
     - 11,748
     - 497.1
     - 77.9
     - 1018.8
     - 38.4
     - 0
     - 0
     - equal
     - 2.4
     - pass
   * - ``apy_dma_issue``
     - 22,512
     - 30,969
     - 519.1
     - 66.7
     - 1057.9
     - 28.7
     - 0
     - 0
     - equal
     - 1.5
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
     - 1.5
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
     - 1.9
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
     - 1.4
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
     - 3.0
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
     - 8.4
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
     - 1.9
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
     - 1.6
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

``make gate`` passed both engine runs. The netlist is 681,903 cells.

Apiary-RNS
----------

The RNS pipeline is 318,639 cells at MACS = 16 (``make synth-rns``), and
``make pnr`` lays it out unit by unit at that size, from the same
configuration and constraints as the engine and from the sources of
``rtl/rns.f``. Each unit but the MAC array is laid out whole. The host
registers are the engine's module with the parameters that ``apy_rns_top``
gives it (one core of one lane, no contexts, and the RNS identity and
configuration words).

.. list-table::
   :header-rows: 1

   * - block
     - top module
     - parameters
     - synthesis cells
   * - control (rings, jobs, sequencer)
     - ``apy_rns_ctrl``
     - default
     - 27,800
   * - MAC lane
     - ``apy_rns_lane``
     - WIDTH = 32, GROUPS = 4, as at MACS = 16
     - 15,001
   * - MAC array around its lanes
     - ``apy_rns_mac``
     - MACS = 16, the lanes as boxes
     - 8,984
   * - DMA
     - ``apy_rns_dma``
     - default
     - 16,428
   * - table store, 24 register-file macros
     - ``apy_rns_table``
     - default
     - 4,922
   * - tile buffer, 16 register-file macros
     - ``apy_rns_tile``
     - MACS = 16
     - 1,164
   * - key FIFO, 8 register-file macros
     - ``apy_rns_keyfifo``
     - MACS = 16
     - 568
   * - output buffer, 8 register-file macros
     - ``apy_rns_obuf``
     - MACS = 16
     - 361
   * - host registers
     - ``apy_host_regs``
     - CORES = 1, LANES = 1, RNS words
     - 5,689

The MAC array is 241,949 cells with its sixteen lanes (make synth-rns), and a
lane alone is 15,001, so the array is past the limit at every shipped MACS (eight lanes
alone are 128,952 cells). We therefore lay out one lane alone, with the
parameters it has at MACS = 16, and the array's own logic (operation queue,
operand stages, result tags and the write to the output buffer) as a block
of its own. Synthesis keeps the lanes as black boxes, and
``syn/box_cut.py cut`` takes them out of the netlist and makes every wire at
a lane pin a bit of a new port. The 528 wires that the lanes drive (each
lane's result and valid) become the input ``from_boxes``, and the 1,092 that
the array drives into them (each lane's operands, and the modulus, p', group
and flags that all sixteen share) become the output ``to_boxes``. These
ports carry the same port budgets as any other. The block then has about
4,000 port bits, so its die is sized for its pins at 8% utilization. Its
synthesis count includes the sixteen boxes. For the proof,
``syn/box_cut.py restore`` puts the boxes back into the routed netlist at
the same port bits, and the proof compares the boxes at their pins.

Paths between units
~~~~~~~~~~~~~~~~~~~

A path from one unit into another is timed in two halves, each against the
port budget of a fifth of the period outside the block. The narrowest paths
of the estimate of the whole pipeline in ``make synth-rns`` run between the
control unit and the DMA (the DMA's request readies into the control unit,
and the ring engine's control-port command), so no block of ``make pnr``
times them whole. We laid out the control unit and the DMA together once, as
``apy_rns_top`` with the other units and the host registers as boxes
(``make pnr-block PNR_BLOCK=apy_rns_ctrl_dma``). The block is 43,419 cells,
past the limit, and is not part of ``make pnr``. It routes every net with no
router violation and meets setup and hold at both corners (56,523 routed
cells, setup 608.6 and 1355.8 ps, hold 73.6 and 31.9 ps at WC and BC). Its
worst setup path at WC runs from a boxed unit's output into the control
unit's ring engine (``lookup_low_q``), so every path from one unit into the
other, or out and back, meets the clock with at least that. Its proof ended
without an answer at the reset synchronizer: the checker finds no partner in
the reference for a copy of the synchronizer's last stage (exit 2). No block
of ``make pnr`` holds the synchronizer, so the block counts for timing
only.

Gate level
~~~~~~~~~~

``make gate`` also synthesizes ``apy_rns_top`` flat at MACS = 8 and runs the
netlist through the RNS top-level testbench with the wrapper
``dv/gate/apy_rns_top.sv``. The test is ``rns_macs8`` (one BCONV, one KSIP
and one LINCOMB job at N = 128), the RNS test built for MACS = 8. The reset
check is ``tb_gate_reset`` with ``APY_GATE_MACS`` defined, the same checks
on the same port names as the engine's. The testbench's port monitor reads
the lanes' busy flag inside the design for its figures. The flat netlist
has no such net, so the wrapper ties it to 0 and a gate-level run reports
no lane figure.

Results
~~~~~~~

The table is from the same ``make pnr`` run as the engine's, with slacks in
ps. The routed cells column counts the block without fill, taps and macros.

.. list-table::
   :header-rows: 1

   * - block
     - synthesis cells
     - routed cells
     - macros
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - proof
     - layout min
     - result
   * - ``apy_rns_ctrl``
     - 27,800
     - 33,971
     - 0
     - 694.4
     - 57.4
     - 1143.1
     - 25.5
     - 0
     - 0
     - equal
     - 1.7
     - pass
   * - ``apy_rns_lane``
     - 15,001
     - 16,489
     - 0
     - 892.7
     - 74.4
     - 1479.1
     - 29.0
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_rns_mac``
     - 8,984
     - 27,286
     - 0
     - 1130.5
     - 59.9
     - 1635.9
     - 27.2
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_rns_dma``
     - 16,428
     - 24,154
     - 0
     - 619.2
     - 74.3
     - 1082.1
     - 33.7
     - 0
     - 0
     - equal
     - 1.4
     - pass
   * - ``apy_rns_table``
     - 4,922
     - 11,237
     - 24
     - 1101.0
     - 76.3
     - 1536.4
     - 35.9
     - 0
     - 0
     - equal
     - 1.8
     - pass
   * - ``apy_rns_tile``
     - 1,164
     - 7,495
     - 16
     - 1200.3
     - 112.5
     - 1586.9
     - 40.4
     - 0
     - 0
     - equal
     - 1.2
     - pass
   * - ``apy_rns_keyfifo``
     - 568
     - 4,561
     - 8
     - 538.6
     - 92.1
     - 1226.3
     - 30.4
     - 0
     - 0
     - equal
     - 1.1
     - pass
   * - ``apy_rns_obuf``
     - 361
     - 5,878
     - 8
     - 1287.0
     - 81.8
     - 1649.5
     - 26.3
     - 0
     - 0
     - equal
     - 0.9
     - pass
   * - host registers (``apy_host_regs``)
     - 5,689
     - 8,345
     - 0
     - 1268.9
     - 82.9
     - 1388.2
     - 35.7
     - 0
     - 0
     - equal
     - 1.2
     - pass

Every unit routes every net with no router violation, meets setup and hold
at both corners with its reset pins timed, and is proved equal to its RTL.
The tile buffer has no reset pins. The MAC array grows from 7,714 cells to
25,969 in layout, 14,397 of them hold buffers, because its 1,620 lane pins
are inputs and outputs with the same minimum delays as any other port.

``make gate`` passed both RNS runs. The netlist of MACS = 8 is 191,341
cells, and ``rns_macs8`` checked 323 write beats and three
completions over 1,626 cycles.

Apiary-Mask
-----------

The Mask block is 364,686 cells at LANES = 2 (``make synth-msk``), and
``make pnr`` lays it out unit by unit at that size, from the sources of
``rtl/msk.f`` and the same configuration and constraints as the other
blocks. The list holds the block's own units and every engine unit to which
the Mask block gives parameters of its own. The scratchpad and the engine
lane keep their engine defaults, so their engine rows above stand for them.
The host registers are the engine's module with the parameters that
``apy_msk_top`` gives it (one core of two lanes, no contexts, the mask
registers, and the Mask identity and configuration words).

.. list-table::
   :header-rows: 1

   * - block
     - top module
     - parameters
     - synthesis cells
   * - masked lane, refresh and join stages
     - ``apy_msk_lane``
     - default, two engine lanes and the cross unit as boxes
     - 3,829
   * - cross unit
     - ``apy_msk_cross``
     - default
     - 25,543
   * - mask unit with its Trivium streams and seed buffer
     - ``apy_msk_mask``
     - LANES = 2, four reductions as boxes
     - 9,308
   * - mask reduction
     - ``apy_msk_reduce``
     - default
     - 7,798
   * - DMA read half
     - ``apy_msk_dma_rd``
     - LAND_W = 9, as in ``apy_msk_dma``
     - 21,842
   * - DMA write half
     - ``apy_msk_dma_wr``
     - default
     - 36,433
   * - DMA, rest
     - ``apy_msk_dma``
     - default, both halves as boxes
     - 2,887
   * - control
     - ``apy_msk_ctrl``
     - default
     - 15,759
   * - core, rest
     - ``apy_msk_core``
     - LANES = 2, every unit as a box
     - 1,789
   * - host registers
     - ``apy_host_regs``
     - CORES = 1, LANES = 2, Mask words and registers
     - 5,757
   * - sequencer
     - ``apy_seq``
     - MASKED = 1
     - 11,562
   * - compute pipeline
     - ``apy_exec``
     - LANES = 2, SHARES = 2, LANE_STAGES = 11, LANE_LEAD = 4
     - 23,078
   * - target port, 15 register-file macros
     - ``apy_mover``
     - RX_DEPTH = 272
     - 13,541
   * - twiddle store
     - ``apy_twiddle``
     - LANES = 2, both multipliers as boxes
     - 33,824
   * - Montgomery multiplier
     - ``apy_mont_mul``
     - default
     - 11,588

Four units would be too large or too wide laid out whole, so each goes with
some of its parts as black boxes, cut out as for the RNS MAC array:

- A masked lane holds two engine lanes and a cross unit besides its own
  refresh and join stages, 59,268 cells in all in ``make synth-msk``.
  ``apy_msk_lane`` is laid out with the engine lanes and the cross unit as
  boxes, and the cross unit is laid out alone.
- The mask unit is 40,232 cells with its four streams in ``make synth-msk``,
  just past the limit. Its four reductions are boxes, and one reduction is
  laid out alone. The Trivium streams and the seed buffer stay inside.
- The twiddle store is 55,905 cells at LANES = 2 in ``make synth-msk``. Its
  two Montgomery multipliers are boxes, and one multiplier is laid out
  alone. The multipliers' operands are escaped wire names in the netlist,
  which ``syn/box_cut.py`` takes as well.
- The core's own logic (the notice FIFO and the wiring of each share) is
  laid out with every unit of the core as a box, and the DMA's with its two
  halves as boxes.

A box's pins become ports of its block, with the same port budgets as any
other port, so each path from a box into its block is timed in two halves.
The core's and the DMA's own logic is small beside the wires between their
units, which all become port bits (8,096 pins of the core and 4,560 of the
DMA), so their dies are sized for their pins at 0.6% and 3% utilization.

Gate level
~~~~~~~~~~

``make gate`` also synthesizes ``apy_msk_top`` flat at LANES = 2 and runs
the netlist through the Mask top-level testbench with the wrapper
``dv/gate/apy_msk_top.sv`` (``make gate-msk-test``). The test is
``msk_smoke``. The reset check is ``tb_gate_reset`` with
``APY_GATE_MSK_LANES`` defined (``make gate-msk-reset``), which holds the
entropy port idle and checks ``entropy_ready`` beside the other control
outputs. The engine and RNS runs tie that name low, since their blocks have
no entropy port.

Results
~~~~~~~

The table is from the same ``make pnr`` run as the engine's. Slacks are in
ps, and the routed cells column counts the block without fill, taps and
macros.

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
   * - ``apy_msk_lane``
     - 3,829
     - 5,745
     - 467.6
     - 58.3
     - 1003.8
     - 24.8
     - 0
     - 0
     - equal
     - 0.9
     - pass
   * - ``apy_msk_cross``
     - 25,543
     - 27,675
     - 1213.9
     - 49.7
     - 1661.0
     - 23.2
     - 0
     - 0
     - equal
     - 1.4
     - pass
   * - ``apy_msk_mask``
     - 9,308
     - 10,327
     - 1608.9
     - 66.1
     - 1808.3
     - 27.0
     - 0
     - 0
     - equal
     - 1.1
     - pass
   * - ``apy_msk_reduce``
     - 7,798
     - 7,921
     - 1148.4
     - 77.6
     - 1598.0
     - 36.7
     - 0
     - 0
     - equal
     - 1.1
     - pass
   * - ``apy_msk_dma_rd``
     - 21,842
     - 27,058
     - 823.4
     - 60.5
     - 1194.6
     - 24.6
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_msk_dma_wr``
     - 36,433
     - 46,125
     - 963.6
     - 66.9
     - 1250.6
     - 29.6
     - 0
     - 0
     - equal
     - 1.9
     - pass
   * - ``apy_msk_dma``
     - 2,887
     - 11,942
     - 435.6
     - 78.7
     - 978.2
     - 39.3
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_msk_ctrl``
     - 15,759
     - 22,294
     - 821.1
     - 39.2
     - 1192.3
     - 19.9
     - 0
     - 0
     - equal
     - 1.5
     - pass
   * - ``apy_msk_core``
     - 1,789
     - 2,587
     - 1168.0
     - 56.1
     - 1339.2
     - 30.6
     - 0
     - 0
     - equal
     - 1.3
     - pass
   * - ``apy_msk_host_regs``
     - 5,757
     - 8,423
     - 1271.1
     - 85.3
     - 1389.8
     - 35.3
     - 0
     - 0
     - equal
     - 1.2
     - pass
   * - ``apy_msk_seq``
     - 11,562
     - 17,718
     - 670.8
     - 57.9
     - 1379.1
     - 24.2
     - 0
     - 0
     - equal
     - 1.4
     - pass
   * - ``apy_msk_exec``
     - 23,078
     - 33,022
     - 1433.4
     - 51.9
     - 1757.6
     - 23.7
     - 0
     - 0
     - equal
     - 1.8
     - pass
   * - ``apy_msk_mover``
     - 13,541
     - 31,732
     - 518.1
     - 53.0
     - 1319.4
     - 24.7
     - 0
     - 0
     - equal
     - 1.9
     - pass
   * - ``apy_msk_twiddle``
     - 33,824
     - 40,463
     - 1099.5
     - 79.9
     - 1589.8
     - 35.8
     - 0
     - 0
     - equal
     - 1.8
     - pass
   * - ``apy_msk_mont_mul``
     - 11,588
     - 12,256
     - 1236.2
     - 78.9
     - 1642.6
     - 34.5
     - 0
     - 0
     - equal
     - 1.2
     - pass

Every block routes every net with no router violation, meets setup and hold
at both corners with its reset pins timed, and is proved equal to its RTL,
the boxes compared at their pins. The least setup slack at WC is 467.6 ps,
in the masked lane's refresh and join stages.

``make gate`` passed both Mask runs. The netlist of LANES = 2 is 350,980
cells, and ``msk_smoke`` checked 65 write beats and one completion over
1,560 cycles.

Paths between units
~~~~~~~~~~~~~~~~~~~

A path from one unit into another is timed in two halves by the blocks
above. The flat netlist that ``make gate-msk-synth`` builds with the
layout's synthesis settings meets the clock by only 4 ps in synthesis's
estimate of the whole (``make synth-msk`` puts the block at +416 ps). Its
latest path runs from the sequencer's command queue (``read_ptr_q``) through
the DMA's share address into the write half's page register
(``u_host_beat.page_q``). We laid out that path whole once, as
``apy_msk_top`` with the sequencer, the core's and DMA's own logic and the
write half inside and every other unit as a box (``make pnr-block
PNR_BLOCK=apy_msk_seq_dma``). The block is 51,791 cells, past the limit,
and is not part of ``make pnr``. It routes every net with no router
violation and meets setup and hold at both corners (101,257 routed cells,
setup 130.4 and 1099.5 ps, hold 62.5 and 27.2 ps at WC and BC). Its worst
setup path at WC runs from a boxed unit's output into the sequencer
(``fault_line_q``), so the command path meets the clock with at least that.
Its proof ended without an answer at the reset synchronizer, as the RNS
control and DMA block's did, so the block counts for timing only.

Not run
-------

Layout of the full design, of a whole core and of the top level of any
block was not run, and neither was a DRC or LVS deck beyond the router's own
check.
