Layout
======

The engine's default build is 2,443,212 cells besides its RAM macros
(``make synth``), far more than one layout run can take, so we lay the design
out block by block. Every block uses the same flow configuration
(``syn/config.mk``) and the same constraints (``syn/apy.sdc``) on ASAP7, one
clock at 400 MHz, timed at the slow (WC) and fast (BC) corners. A block
stays at or under 40,000 cells as synthesis counts them. A block that is
larger at the default size is built at the smallest shipped CORES or LANES,
or else as its own units. The list and the parameters are kept in
``syn/blocks.mk``.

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
   * - host registers
     - ``apy_host_regs``
     - CORES = 8, LANES = 4
   * - sequencer
     - ``apy_seq``
     - default
   * - scratchpad, 48 register-file macros
     - ``apy_spad``
     - default
   * - mover, 5 register-file macros
     - ``apy_mover``
     - default
   * - key port
     - ``apy_keyport``
     - default
   * - lane
     - ``apy_lane``
     - default
   * - dispatcher
     - ``apy_dispatch``
     - CORES = 8
   * - key bank, 2 RAM macros
     - ``apy_keymem_bank``
     - default
   * - compute pipeline and address generators
     - ``apy_exec``
     - LANES = 1
   * - twiddle store
     - ``apy_twiddle``
     - LANES = 1
   * - DMA command queue
     - ``apy_dma_cmd``
     - CORES = 8
   * - DMA issue stage
     - ``apy_dma_issue``
     - CORES = 8
   * - DMA read path
     - ``apy_dma_rd``
     - CORES = 8
   * - DMA write path
     - ``apy_dma_wr``
     - CORES = 8
   * - DMA network port
     - ``apy_dma_out``
     - CORES = 8
   * - network request plane
     - ``apy_noc_plane``
     - as in ``apy_noc`` at CORES = 1 (2 inputs, 17 outputs)
   * - network response plane
     - ``apy_noc_plane``
     - as in ``apy_noc`` at CORES = 1 (17 inputs, 2 outputs)

The whole DMA is 51,746 cells even at CORES = 1 (``make synth-unit
UNIT=apy_dma UNIT_PARAMS="CORES 1"``), so its five units are laid out alone at
the default eight cores. The network is 110,001 cells at CORES = 1 (the same
with ``UNIT=apy_noc``), and its request plane is laid out alone at that size.
The compute
pipeline is laid out at LANES = 1, its smallest build, which the Mask block
ships; the engine's builds have two lanes or more.

The twiddle store keeps its two seed tables in flops and holds one multiplier
per lane. Each table is exactly 4,096 bits, the RAM wrapper's threshold, so
it stays in flops. At LANES = 1, the bring-up size, the store is still
44,019 cells, 10,361 of them registers (``make synth-unit UNIT=apy_twiddle
UNIT_PARAMS="LANES 1"``), and the two tables hold 8,192 of those registers.

Two blocks are therefore laid out whole past 40,000 cells. The response plane
has an input for every key bank and core, so it has 17 inputs at any size,
and its crossbar is logic of the plane itself, with no smaller unit to lay
out alone. The twiddle store is laid out at LANES = 1, its smallest size.
``PNR_WHOLE`` in ``syn/blocks.mk`` names both (and the two blocks that
time paths between units of Apiary-RNS and Apiary-Mask, below), and the
table reports them as "pass, whole" when they meet every other check.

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
the clock tree reaches the registers a hundred ps or more later, depending
on the block's size (*Results*). Each input path therefore needs that much
delay in hold buffers. The flow's own hold repair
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

Every measured figure of this document comes from one of the runs below.
Between 443be53 and a04c58c the RTL changed in six files only: the
sequencer (``apy_seq.sv``) and the engine's DMA (``apy_dma.sv``,
``apy_dma_cmd.sv``, ``apy_dma_issue.sv``, ``apy_dma_rd.sv`` and
``apy_dma_wr.sv``). The layout's configuration, constraints, hooks and make
targets did not change.

.. list-table::
   :header-rows: 1

   * - run
     - commit
     - figures
   * - ``make pnr`` of all 41 blocks
     - 443be53
     - the layout rows marked 443be53
   * - ``make pnr-block`` of every block of ``make pnr`` whose sources
       changed, one at a time: ``apy_seq``, ``apy_dma_cmd``,
       ``apy_dma_issue``, ``apy_dma_rd``, ``apy_dma_wr`` and ``apy_msk_seq``
     - a04c58c
     - the layout rows marked a04c58c
   * - ``make pnr-block`` of ``apy_rns_ctrl_dma``
     - a04c58c
     - the paths between units of Apiary-RNS
   * - ``make synth`` and ``make synth-rns``
     - a04c58c
     - the size of each block and of its units
   * - ``make synth-unit`` of ``apy_dma`` and ``apy_noc`` at CORES = 1 and
       of ``apy_twiddle`` at LANES = 1
     - a04c58c
     - the sizes given under *Blocks*
   * - the synthesis and box cut of ``make pnr-block``, without the
       layout, for ``apy_rns_mac``, ``apy_msk_core`` and the response plane
     - a04c58c
     - the port bits of these blocks
   * - ``make synth`` and the six targets of ``make gate``
     - 90f4771
     - the gate-level results, on the tree of this release; ``make synth``
       gave the figures of a04c58c
   * - ``make pnr-block`` of ``apy_msk_dma_wr``, one at a time
     - 9a474bf
     - the layout row marked 9a474bf
   * - ``make pnr-block`` of ``apy_msk_dma_rd``, ``apy_msk_dma`` and
       ``apy_msk_seq_dma``, one at a time, then ``make synth-msk``,
       ``make gate-msk-test`` and ``make gate-msk-reset``
     - 4672f44
     - the layout rows marked 4672f44, the port bits of ``apy_msk_dma``,
       the Mask paths between units, the Mask block's size and its
       gate-level results

After a04c58c the RTL changed only in the Mask DMA (``apy_msk_dma.sv``,
``apy_msk_dma_rd.sv`` and ``apy_msk_dma_wr.sv``). Its three blocks were laid
out again, the write half on 9a474bf, whose ``apy_msk_dma_wr.sv`` is that of
4672f44 and of this release, and the rest on 4672f44. 4672f44 holds the RTL
of this release. A block of ``make pnr`` that was not laid out again keeps
its figures of 443be53, because no source that it reads changed. ``git diff 443be53
a04c58c`` over the files of ``rtl/apy.f``, ``rtl/rns.f`` and ``rtl/msk.f``
shows the six files above and no other, and none of these blocks
instantiates any of the six. The Mask core (``apy_msk_core``) holds the
sequencer as a box, and the sequencer's ports did not change.

The run of 443be53 laid the blocks out in three streams of
``make pnr-block`` side by side, each flow on three threads, on a machine
shared with other jobs, and ``make pnr-table`` printed its table. The runs of
a04c58c laid out one block at a time, each flow on three threads, and
``make pnr-table`` printed the rows of the blocks they laid out. Slacks are
in ps. The routed cells column counts the routed block without fill, taps
and macros, hold buffers included. The layout column is the time of the flow
alone in minutes, without synthesis and the proof.

.. list-table::
   :header-rows: 1

   * - block
     - commit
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
     - 443be53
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
     - a04c58c
     - 11,620
     - 17,543
     - 625.8
     - 55.8
     - 1362.7
     - 24.2
     - 0
     - 0
     - equal
     - 1.6
     - pass
   * - ``apy_spad``
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - a04c58c
     - 8,629
     - 11,806
     - 537.9
     - 88.9
     - 1032.4
     - 39.0
     - 0
     - 0
     - equal
     - 1.8
     - pass
   * - ``apy_dma_issue``
     - a04c58c
     - 22,189
     - 30,876
     - 527.5
     - 60.2
     - 1052.9
     - 25.8
     - 0
     - 0
     - equal
     - 2.4
     - pass
   * - ``apy_dma_rd``
     - a04c58c
     - 8,635
     - 17,922
     - 577.8
     - 83.0
     - 1056.0
     - 17.6
     - 0
     - 0
     - equal
     - 2.1
     - pass
   * - ``apy_dma_wr``
     - a04c58c
     - 19,256
     - 30,693
     - 388.3
     - 67.1
     - 964.5
     - 14.9
     - 0
     - 0
     - equal
     - 2.4
     - pass
   * - ``apy_dma_out``
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
the DMA's read and write paths) route clean with the pin-access hook.

Layout adds many cells to each block: hold buffers on input paths, and
buffers and tie cells at the ports. In the six blocks laid out on a04c58c
the clock reaches the registers of the worst hold paths 105 to 172 ps late
at WC, against the inputs' minimum delay of 20 ps. There the hold repair inserted 4,284 buffers
into the sequencer, which grew by 5,923 cells, and 7,583 into the DMA write
path, which grew by 11,437. The DMA command queue grew by 3,177 cells, of
which the hold repair inserted only 485, against 2,069 port buffers and
1,635 tie cells. The response plane, with 5,831 port bits, doubles (86,558
cells to 164,112).

``make gate-test`` and ``make gate-reset`` passed. The netlist of CORES = 1,
LANES = 2 is 685,455 cells, and ``job_n64`` checked 33 writes and one
completion over 1,664 cycles.

Apiary-RNS
----------

The RNS pipeline is 300,578 cells at MACS = 16 (``make synth-rns``), and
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
   * - control (rings, jobs, sequencer)
     - ``apy_rns_ctrl``
     - default
   * - MAC lane
     - ``apy_rns_lane``
     - WIDTH = 32, GROUPS = 4, as at MACS = 16
   * - MAC array around its lanes
     - ``apy_rns_mac``
     - MACS = 16, the lanes as boxes
   * - DMA
     - ``apy_rns_dma``
     - default
   * - table store, 24 register-file macros
     - ``apy_rns_table``
     - default
   * - tile buffer, 16 register-file macros
     - ``apy_rns_tile``
     - MACS = 16
   * - key FIFO, 8 register-file macros
     - ``apy_rns_keyfifo``
     - MACS = 16
   * - output buffer, 8 register-file macros
     - ``apy_rns_obuf``
     - MACS = 16
   * - host registers
     - ``apy_host_regs``
     - CORES = 1, LANES = 1, RNS words

The MAC array is 241,994 cells with its sixteen lanes (``make synth-rns``),
and a lane alone is 15,001 in its layout synthesis, so the array is past the
limit at every shipped MACS. We therefore lay out one lane alone, with the
parameters it has at MACS = 16, and the array's own logic (operation queue,
operand stages, result tags and the write to the output buffer) as a block
of its own. Synthesis keeps the lanes as black boxes, and
``syn/box_cut.py cut`` takes them out of the netlist and makes every wire at
a lane pin a bit of a new port. The 528 wires that the lanes drive (each
lane's result and valid) become the input ``from_boxes``, and the 1,284 that
the array drives into them (each lane's operands, and the modulus, p', group
and flags that all sixteen share) become the output ``to_boxes``. These
ports carry the same port budgets as any other. The block then has 4,212
port bits, 2,400 of its own, so its die is sized for its pins at 8%
utilization. Its
synthesis count includes the sixteen boxes. For the proof,
``syn/box_cut.py restore`` puts the boxes back into the routed netlist at
the same port bits, and the proof compares the boxes at their pins.

Paths between units
~~~~~~~~~~~~~~~~~~~

A path from one unit into another is timed in two halves, each against the
port budget of a fifth of the period outside the block. The control unit and
the DMA have the least slack of the pipeline's units in ``make synth-rns``
(+243 and +88 ps, each on a path within its own unit), and the paths between
them (the DMA's request readies into the control unit, and the ring engine's
control-port command) are timed whole by no block of ``make pnr``. We
therefore lay out the two units together, as ``apy_rns_top`` with the other
units and the host registers as boxes (``make pnr-block
PNR_BLOCK=apy_rns_ctrl_dma``). The block is 43,419 cells, past the limit,
and is not part of ``make pnr``. It routes every net with no router
violation and meets setup and hold at both corners (56,523 routed cells,
setup 608.6 and 1355.8 ps, hold 73.6 and 31.9 ps at WC and BC). Its worst
setup path at WC runs from a boxed unit's output into the control unit's
ring engine (``lookup_low_q``), so every path from one unit into the other,
or out and back, meets the clock with at least that. Of its 1,236 reset
pins, the 9 of the synchronizer's own flops are untimed, as their input from
``rst_n`` is a false path, and every other one is timed. Its proof ends
without an answer at the reset synchronizer: the checker finds no partner in
the reference for a copy of the synchronizer's last stage
(``g_copy[1].release_q``, exit 2). No block of ``make pnr`` holds the
synchronizer, so the block counts for timing only, and ``syn/pnr_table.py``
marks it as failing for the untimed pins and the proof.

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

Every row of the table is from the ``make pnr`` run of 443be53, with slacks
in ps, since no RNS source changed after it. The routed cells column counts
the block without fill, taps and macros.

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
The tile buffer has no reset pins. The MAC array grows from 8,984 cells in
synthesis, the sixteen boxes included, to 27,286 in layout, because
its 1,812 lane pins are inputs and outputs with the same minimum delays as
any other port.

``make gate-rns-test`` and ``make gate-rns-reset`` passed. The netlist of
MACS = 8 is 191,341 cells, and ``rns_macs8`` checked 323 write beats and
three completions over 1,626 cycles.

Apiary-Mask
-----------

The Mask block is 366,679 cells at LANES = 2 (``make synth-msk``), and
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
   * - masked lane, refresh and join stages
     - ``apy_msk_lane``
     - default, two engine lanes and the cross unit as boxes
   * - cross unit
     - ``apy_msk_cross``
     - default
   * - mask unit with its Trivium streams and seed buffer
     - ``apy_msk_mask``
     - LANES = 2, four reductions as boxes
   * - mask reduction
     - ``apy_msk_reduce``
     - default
   * - DMA read half
     - ``apy_msk_dma_rd``
     - LAND_W = 9, as in ``apy_msk_dma``
   * - DMA write half
     - ``apy_msk_dma_wr``
     - default
   * - DMA, rest
     - ``apy_msk_dma``
     - default, both halves as boxes
   * - control
     - ``apy_msk_ctrl``
     - default
   * - core, rest
     - ``apy_msk_core``
     - LANES = 2, every unit as a box
   * - host registers
     - ``apy_host_regs``
     - CORES = 1, LANES = 2, Mask words and registers
   * - sequencer
     - ``apy_seq``
     - MASKED = 1
   * - compute pipeline
     - ``apy_exec``
     - LANES = 2, SHARES = 2, LANE_STAGES = 11, LANE_LEAD = 4
   * - target port, 15 register-file macros
     - ``apy_mover``
     - RX_DEPTH = 272
   * - twiddle store
     - ``apy_twiddle``
     - LANES = 2, both multipliers as boxes
   * - Montgomery multiplier
     - ``apy_mont_mul``
     - default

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
units, which all become port bits (8,098 of the core and 4,602 of the DMA
once their boxes are cut), so their dies are sized for their pins at 0.6%
and 3% utilization.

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

The commit column names the run of each row, as in the engine's table. The
sequencer (``apy_msk_seq``) and the DMA's three blocks are the only Mask
blocks whose sources changed after 443be53. Slacks are in ps, and the routed cells column counts the block
without fill, taps and macros.

.. list-table::
   :header-rows: 1

   * - block
     - commit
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 4672f44
     - 18,669
     - 24,163
     - 965.0
     - 58.6
     - 1252.2
     - 26.4
     - 0
     - 0
     - equal
     - 2.1
     - pass
   * - ``apy_msk_dma_wr``
     - 9a474bf
     - 36,679
     - 46,779
     - 906.3
     - 69.0
     - 1236.8
     - 30.2
     - 0
     - 0
     - equal
     - 2.8
     - pass
   * - ``apy_msk_dma``
     - 4672f44
     - 3,499
     - 11,472
     - 455.6
     - 78.8
     - 990.9
     - 37.5
     - 0
     - 0
     - equal
     - 1.7
     - pass
   * - ``apy_msk_ctrl``
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - a04c58c
     - 11,561
     - 18,045
     - 645.2
     - 58.1
     - 1367.9
     - 26.2
     - 0
     - 0
     - equal
     - 2.0
     - pass
   * - ``apy_msk_exec``
     - 443be53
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
     - 443be53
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
     - 443be53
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
     - 443be53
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
the boxes compared at their pins. The least setup slack at WC is 455.6 ps,
in the DMA's own logic around its halves.

``make gate-msk-test`` and ``make gate-msk-reset`` passed. The netlist of
LANES = 2 is 351,649 cells, and ``msk_smoke`` checked 65 write beats and one
completion over 1,484 cycles.

Paths between units
~~~~~~~~~~~~~~~~~~~

A path from one unit into another is timed in two halves by the blocks
above. The flat netlist that ``make gate-msk-synth`` builds with the
layout's synthesis settings meets the clock by only 14 ps in synthesis's
estimate of the whole (``make synth-msk`` puts the block at +349 ps). Its
latest path now lies inside the sequencer's issue stage (``s1_instr_q`` to
``s2_q``), which the sequencer's own block times. The command path from the
sequencer's queue through the DMA's share address into the DMA's halves has
been the latest in earlier netlists, and we lay it out whole, as
``apy_msk_top`` with the sequencer, the core's and DMA's own logic and the
write half inside and every other unit as a box (``make pnr-block
PNR_BLOCK=apy_msk_seq_dma``). The block is 52,490 cells, past the limit, and
is not part of ``make pnr``. It routes every net with no router violation and
meets setup and hold at both corners (101,692 routed cells, setup 186.2 and
957.4 ps, hold 54.8 and 25.0 ps at WC and BC). Its worst setup path at WC
runs from a boxed unit's output into the sequencer (``fault_line_q``), so
the command path meets the clock with at least that. As in the RNS block of
control unit and DMA, the 6 reset pins of the synchronizer's own flops are
untimed and the other 1,933 are timed, and the proof ends without an answer
at the synchronizer (``g_copy[2].release_q``, exit 2), so the block counts
for timing only.

Not run
-------

Layout of the full design, of a whole core and of the top level of any
block was not run, and neither was a DRC or LVS deck beyond the router's own
check.
