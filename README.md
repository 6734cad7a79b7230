# Apiary-NTT

This repository holds the Apiary family of lattice-cryptography blocks in
SystemVerilog: the NTT engine, described first, Apiary-RNS, the RNS
base-conversion and key-switching pipeline (section *Apiary-RNS* below), and
Apiary-Mask, a first-order masked polynomial-arithmetic block for signing
that is still in bring-up (section *Apiary-Mask*). Each block has its own
top, ports and register header and is usable alone.

Apiary-NTT is a lattice-cryptography offload engine. Host
software queues jobs in rings in its own memory, and the block runs each job on
one of its cores: a short program of negacyclic number-theoretic transforms
(64 to 4,096 points, any odd modulus below 2^31), pointwise arithmetic and
moves between the core's scratchpad, host buffers and a 256 KiB key memory
whose lines are tagged by owner context. A job's timing and addresses never
depend on coefficient or key data, and no core ever sees a key line owned by
another context.

```
             AXI4-Lite                                AXI4 256-bit manager
                 |                                             |
        +--------v---------+   descriptors, completions  +-----v-----+
        | host registers   |<--------------------------->|    DMA    |
        | dispatcher       |        control port         | 16 bursts |
        +--+------------+--+                             +--+----+---+
   jobs,   |            | irq                 commands,     |    |
   abort   |                                  landing credits    |
        +--v--------------------------------------------------------v--+
        |        network: request plane and response plane             |
        +--+-----------+-----------+-------------+-----------------+----+
           |           |           |             |                 |
       +---v---+   +---v---+   +---v---+   +-----v-----+     +-----v-----+
       | core0 |   | core1 |...| coreN |   | key bank0 | ... | key bank15|
       +-------+   +-------+   +-------+   +-----------+     +-----------+
   core: sequencer -> address generator -> scratchpad (8 banks) -> lanes
         -> scratchpad; twiddle store; target-port mover; key port
```

This is release 1.0: the version field of the `CONFIG` register reads 0x10.

## Features

- CORES = 1, 2, 4, 8 (default) or 16 cores, LANES = 2, 4 (default) or 8
  Montgomery butterfly lanes per core, one clock, one active-low reset.
- Forward (Cooley-Tukey) and inverse (Gentleman-Sande) negacyclic transforms,
  complete or one layer short, in place with no reordering pass; PMUL, PADD,
  PSUB and BASEMUL; N, q and the layer count set per job.
- Conflict-free banked scratchpad at every N and LANES, two interleaved
  compute streams, movers that use the banks the lanes leave free.
- Twiddles computed just ahead of the lanes from two 64-entry seed tables
  fetched with every job, so jobs on different moduli follow each other
  without a table load.
- Eight rings with up to four descriptor reads and four completion writes in
  flight, completion entries reserved at fetch, completions with a phase bit,
  per-ring abort, interrupt, context release.
- Key memory of 4,096 lines in sixteen banks with owner tags, zeroed faulting
  reads, dropped foreign writes, reset and release sweeps.
- AXI4 manager with sixteen bursts in flight, read data interleaved across IDs,
  out-of-order write responses, 4 KiB-safe INCR bursts, clean abort.

The behaviour at the ports and registers is specified in
[doc/interface.rst](doc/interface.rst), the design is explained in
[doc/architecture.rst](doc/architecture.rst), and the C register header is
[sw/apy_regs.h](sw/apy_regs.h).

## Building and testing

The test command is `make test`, for all three blocks. `.ci/run` installs
what the checks need and runs `make -j ci`, in which lint (a step per build),
the parts of `make test` (`model-test`, `unit`, `top`, `top-random`,
`ct-compare`, `perf`, `rns-top`, `rns-top-random`, `rns-ct-compare`,
`rns-perf`, `msk-model`, `msk-top`, `msk-top-random`, `msk-perf` and
`msk-ct-compare`), formal, elab, mutants and coverage are make targets of
their own, each with its log in `build/ci`. They share the processors through make's job server, so that no more processes run
than the machine has processors (verification plan, *Continuous
integration*).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build of the three blocks |
| `make test` | the reference model's own checks, the unit tests, and every top-level test of the three blocks in the simulator, and in Verilator at every build of up to eight cores (one to eight cores, MACS = 8 to 32, Mask LANES = 2 and 4; `VERILATOR_MAX_CORES=16` adds the sixteen-core model); an engine or RNS test whose two runs end on different cycles or differ on the manager port fails |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point coverage of the Verilator runs of `make test` |
| `make formal` | the SymbiYosys proofs and the constant-time miter in simulation |
| `make mutants` | planted faults from `dv/mutants/table.tsv`, each run against its test |
| `make model` | the Murphi models of the network and key bank (outside CI) |
| `make synth` | synthesis and timing of the default build at the ASAP7 slow corner (outside CI) |
| `make synth-rns` | the same for Apiary-RNS at MACS = 16 (outside CI) |
| `make synth-msk` | the same for Apiary-Mask at LANES = 2 (outside CI) |
| `make pnr` | synthesis, layout and the equivalence proof of every block in `syn/blocks.mk`, then their table (outside CI, see [doc/layout.rst](doc/layout.rst)) |
| `make equiv` | the equivalence proofs of the routed netlists that `make pnr` left (outside CI) |
| `make gate` | the synthesized netlists of CORES = 1, LANES = 2, of Apiary-RNS at MACS = 8 and of Apiary-Mask at LANES = 2 run `job_n64`, `rns_macs8` and `msk_smoke`, and leave reset from unknown state with every control output known (outside CI) |

The simulator, synthesis, layout and equivalence tools are named only in
[tools/](tools/README.rst).

## Measured results

Figures of the default build (CORES = 8, LANES = 4) unless the row says
otherwise. `make test` writes them to `build/top/results.txt`.

| figure | target | measured | make target |
|---|---|---|---|
| butterfly utilization, forward NTT, N = 1,024 | at least 85% | 90.1% (1,280 issue cycles over 1,420) | `make test` |
| the same at LANES = 2 (one core), two forward NTTs interleaved | reported beside | 99.5% | `make test` (`job_n1024`) |
| utilization, two NTTs interleaved, N = 64 | at least 60% | 65.8% (96 over 146) | `make test` (`perf_pair_n64`) |
| the same at LANES = 2 (one core), two NTTs interleaved at N = 256 | reported beside | 93.0% | `make test` (`interleave_pairs_l2`) |
| the same two figures at LANES = 8 (one core) | reported beside | 65.0% for a forward NTT at N = 1,024 beside a load that steals 29 cycles (81.4% for an INTT alone); 40.3% for two NTTs at N = 64 whose second starts 8 cycles late | `make test` (`lanes8_mixed`, `interleave_pairs_l8`) |
| cores busy, 64 jobs across the rings, keys resident | at least 90% | 95.8% | `make test` (`multicore_c8`) |
| cores busy, 64 short jobs, keys resident, N = 64 and N = 256 | reported beside | 94.2% and 96.7% at eight cores; 85.7% and 87.5% at sixteen | `make test` (`busy_short_c8_n64`, `busy_short_c8_n256`, `busy_short_c16_n64`, `busy_short_c16_n256`) |
| seed wait of a job promoted behind a loading job on another modulus (design-review case 8) | none | 0 cycles for 4 of 4 jobs | `make test` (`dr8_back_to_back`) |
| cores busy, N = 4,096 with a new modulus per job (design-review case 9) | reported | 96.9%; no job waited for its seeds | `make test` (`dr9_new_modulus`) |
| host port read rate with one core transforming and every core loading (design-review case 10) | reported beside the same loads alone | 0.839 against 0.890 beats a cycle; lowest core 0.096 beats a cycle, above the review's failure level of 1/17 | `make test` (`dr10_load_during_ntt`) |
| lane idle cycles spent on seeds, N = 64 job then N = 4,096 on a new modulus (second review case 6) | none | 0 of 1,085 | `make test` (`sr6_small_then_large`) |
| unloaded key read latency, request handshake to second response flit | at most 8 cycles | 8 cycles | `make test` |
| constant-time pair, manager-port handshakes and completion cycles | identical | identical | `make test` (`ct_a`, `ct_b`) |
| lines and branches of the RTL of the three blocks covered (Verilator runs of every unit test and of every top-level build of up to eight cores), test-plan cover points of the engine, Apiary-RNS and Apiary-Mask | at least 90% each, every cover point | 99.1% of lines (4,525 of 4,565), 98.9% of branches (2,110 of 2,134), 73 of 73 cover points, and 13 of 13 other cover properties of the checkers | `make coverage` |
| proofs: Montgomery reducer at 12 bits, constant-time miter, key isolation, network order and head-flit bound | pass; a bounded proof states its depth | 21 of 21 tasks pass with no bound: key isolation at the bank alone and behind the network by k-induction from reset, the core's constant-time miter composed from the compute-pipeline, twiddle-store, mover, landing-FIFO and key-bank miters by signal correspondence, the multiplier's pipeline by induction over its stages, the others unbounded | `make formal` |
| planted faults | all killed, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Murphi models of the network and key bank | no error, under five minutes each | no error; 392,755 and 1,099,733 states | `make model` |

Synthesis of the default build at 400 MHz at the ASAP7 slow corner
(`make synth`, run on commit 90f4771, whose RTL is that of this release,
with the same figures as on a04c58c) gives 2,443,212 cells (486,127 registers) besides the RAM
macros. Every unit meets the clock, the DMA with the least to spare (19 ps,
on the path from the sequencer's command queue through the DMA's acceptance),
and the estimate of the whole is met with 54 ps to spare. Every reset pin is timed for
recovery and removal from the copy of the reset synchronizer that drives it,
with the copies' nets ideal, because each unit's layout buffers its own net
and times it from its port. Only the synchronizer's own asynchronous input is
a false path. The lane takes nine cycles in every mode, seven of them in the
Montgomery multiplier, and the twiddle store answers a lookup in ten. A row
counts every instance of its unit.

| unit | cells | worst slack (ps) | reset registers | recovery (ps) | removal (ps) |
|---|---|---|---|---|---|
| lane | 486,272 | +610 | 1,632 | +2,428 | +57 |
| compute pipeline | 235,656 | +754 | 7,400 | +2,428 | +57 |
| sequencer | 94,280 | +392 | 2,928 | +2,428 | +57 |
| scratchpad | 26,824 | +1,009 | 64 | +2,428 | +57 |
| twiddle store | 632,608 | +830 | 272 | +2,428 | +57 |
| mover | 102,528 | +454 | 704 | +2,420 | +48 |
| key port | 146,016 | +625 | 1,272 | +2,420 | +48 |
| core, rest | 9,165 | +1,357 | 648 | +2,428 | +57 |
| network | 233,185 | +574 | 1,387 | +2,420 | +48 |
| key memory | 383,747 | +267 | 33,560 | +2,420 | +48 |
| DMA | 67,199 | +19 | 5,016 | +2,386 | +75 |
| dispatcher | 19,186 | +338 | 903 | +2,420 | +48 |
| host registers | 6,493 | +809 | 1,351 | +2,420 | +48 |

Every block is laid out alone from the one flow configuration and SDC in
`syn/` (`make pnr`, [doc/layout.rst](doc/layout.rst)), at or under 40,000
cells where its size allows. All seventeen blocks route every net with no
router violation, meet setup and hold at the slow (WC) and fast (BC) corners
at 400 MHz with their reset pins timed, and are proved equal to their RTL.
The figures of the three blocks' tables are from one `make pnr` of all 41
blocks on commit 443be53. The sequencer and the four DMA blocks of the engine
changed after that run and were laid out again, one at a time, on commit
a04c58c (`make pnr-block`), with the Mask sequencer. Every other engine
block's RTL is the same in both runs and in this release. The layout
document gives each row's commit. Slacks are in ps.

| block | parameters | synthesis cells | setup WC | hold WC | setup BC | hold BC |
|---|---|---|---|---|---|---|
| host registers | CORES = 8, LANES = 4 | 6,409 | 1,176 | 90 | 1,346 | 43 |
| sequencer | default | 11,620 | 626 | 56 | 1,363 | 24 |
| scratchpad, 48 register-file macros | default | 3,841 | 915 | 57 | 1,238 | 40 |
| mover, 5 register-file macros | default | 13,133 | 985 | 58 | 1,523 | 23 |
| key port | default | 18,631 | 1,406 | 50 | 1,731 | 22 |
| lane | default | 15,389 | 906 | 71 | 1,480 | 33 |
| compute pipeline (lanes now in the core) | LANES = 1 | 12,116 | 1,454 | 56 | 1,776 | 24 |
| twiddle store (laid out whole) | LANES = 1 | 44,139 | 1,181 | 77 | 1,640 | 34 |
| DMA command queue | CORES = 8 | 8,629 | 538 | 89 | 1,032 | 39 |
| DMA issue stage | CORES = 8 | 22,189 | 528 | 60 | 1,053 | 26 |
| DMA read path, 8 register-file macros | CORES = 8 | 8,635 | 578 | 83 | 1,056 | 18 |
| DMA write path, 8 register-file macros | CORES = 8 | 19,256 | 388 | 67 | 965 | 15 |
| DMA network port | CORES = 8 | 10,381 | 977 | 65 | 1,247 | 31 |
| network request plane | as at CORES = 1 | 26,698 | 948 | 76 | 1,507 | 34 |
| network response plane (laid out whole) | 17 inputs at any size | 86,558 | 575 | 80 | 1,336 | 37 |
| key bank, 2 RAM macros | default | 23,346 | 1,005 | 74 | 1,537 | 19 |
| dispatcher | CORES = 8 | 19,752 | 734 | 73 | 1,160 | 33 |

The synthesized netlist of CORES = 1, LANES = 2 (685,455 cells) passes
`job_n64` in the simulator and, started from unknown state, leaves reset with
every valid, ready, irq and AXI handshake output known (`make gate-test` and
`make gate-reset`, both in `make gate`, run on commit 90f4771).

## Known issues

Each line names a gap and its reason. Tests that fail stay in the suite and
are listed in `dv/known_failures.txt`.

- Two blocks are laid out whole past 40,000 cells (`make pnr`). The network's
  response plane has 17 inputs at any size (86,558 cells). The twiddle store
  is 44,139 cells at LANES = 1, because its two seed tables of exactly 4,096
  bits each stay in flops below the RAM wrapper's macro threshold. The exec
  twiddle FIFOs at LANES = 8 sit at the same threshold.
- Layout of a whole core, of the top level or of the full design has not been
  run, and no DRC or LVS deck beyond the router's own check.
- Cores busy with 64 short jobs at sixteen cores is 85.7% at N = 64 and 87.5%
  at N = 256, below the 90% stated for the default build (table above).
- A job started on an idle core can wait for its own seeds, because their
  fetch is served at lower priority behind the job's own HLOAD. One job of
  eight once waited 37 cycles in `dr9_new_modulus`; none waited in the last
  run. Jobs promoted from pending never waited.
- The key bank's sweep reads the release context from its port in every
  cycle, so the key memory must hold it for the whole sweep (asserted in the
  bank's checker).
- Utilization at LANES = 8 is below the default build's targets (see the
  table); the targets are stated for the default build.
- Two planted faults are waived with reasons in `dv/mutants/waived.txt`.
- CI's length was measured on this machine only. Commit 23f1d29 (the RTL of
  7c01841), from a clean clone with an empty HOME and nothing beside it,
  passed every step in 1,110 s on eight processors (8,299 processor seconds)
  and in 4,568 s (76 minutes) confined to two. An earlier run of 7c01841 on
  eight processors took 17,119 processor seconds; the difference was not
  looked into further (verification plan, *Continuous integration*). One
  earlier run on the CI machine failed six top-level runs that its output did
  not name, and no run here reproduced them; CI's output now ends with the
  failing lines of every failed step.
- The core's constant-time proof assumes at the core what the compute
  pipeline, twiddle store and mover tasks prove, and the mover's task
  assumes what the landing FIFO tasks prove. This holds because none of
  these units has a path from an input to an output within one cycle, which
  was read from the RTL and is not checked in CI (see the formal notes). The
  key-isolation cover starts after the reset sweep, while the proofs
  themselves start from reset.
- The simulators were once seen to differ by a few cycles at eight cores on
  a seed that was not recorded. It did not recur at the tests' own seeds or
  at 15 others. Two testbench races on host-memory controls were fixed, and
  `make test` now fails any test on which the simulators disagree.
- `fault_meet` makes a KLOAD's key fault meet an HSTORE's SLVERR and a
  KEYSTORE's key fault in one cycle, but not an HLOAD's bus error: both
  land in the scratchpad through the mover in turns, and their notices came
  an odd number of cycles apart. A key instruction ahead of a DMA
  instruction in program order cannot meet it at one core, because issue
  is in order.
- The testbench's check that an aborted job's completion waits for its bursts
  is kept per ring, so `ctl_abort` arms it only in rounds where the aborted
  ring holds one job.
## Apiary-RNS

Apiary-RNS is the RNS base-conversion and key-switching pipeline of the
family, a block of its own (top `apy_rns_top`) with its own register port,
AXI4 manager port and interrupt, usable without the engine. It runs the
residue-number-system steps of a hybrid key switch for homomorphic
encryption on operands in host memory: fast base conversion (BCONV) for ModUp
and ModDown, the inner product with the key-switching key (KSIP), and the
subtract-and-scale of ModDown and rescale (LINCOMB). Its host port follows
the engine's programming model, so one driver serves both.

```
        AXI4-Lite                                      AXI4 256-bit manager
            |                                                   |
   +--------v--------+  descriptors, completions  +-------------v------------+
   | host registers  |<-------------------------->|  DMA: reads, one ID,     |
   | control: rings, |--- table reads ----------->|  writes, one ID, 16 each |
   | jobs, sequencer |--- data reads ------------>+--+-------+-------+----^--+
   |                 |--- write requests -------->   |tables |tiles  |keys| output
   +--------+--------+                     +--------v-+ +----v---+ +-v----+ | blocks
            |  block operations            | table    | | tile   | | key  | |
            +----------------------------->| store    | | buffer | | FIFO | |
                                           +----+-----+ +---+----+ +--+---+ |
                                                |           |         |     |
                                           +----v-----------v---------v--+  |
                                           | MAC array (MACS lanes),     |--+
                                           | output buffer               |
                                           +-----------------------------+
```

This is release 1.0 of Apiary-RNS: the version field of its `CONFIG`
register reads 0x10.

### Features

- MACS = 8, 16 (default) or 32 multiply-accumulate lanes, one clock, one
  active-low reset.
- BCONV with S = 1 to 32 source and T = 1 to 64 target limbs, KSIP with
  D = 1 to 16 digits, LINCOMB with one or two operands, E = 1 to 64 limbs,
  N any multiple of 64 from 64 to 65,536; every result the specification's
  Montgomery sum of products for any data and key words.
- Constant tables checked before any data access (moduli, p', constants),
  two table slots so that the next job's table loads while a job runs.
- Three decoupled streams of reads, block operations and writes; every read
  issued into reserved landing space, up to 16 read and 16 write bursts in
  flight, lanes that never stall.
- Eight rings with the engine's registers, ring rules, phase bits, abort and
  interrupt; completions in job order; FENCE between jobs; clean stops on
  abort and bus errors.

The behaviour at the ports is specified in
[doc/rns_interface.rst](doc/rns_interface.rst), the design is explained in
[doc/rns_architecture.rst](doc/rns_architecture.rst), and the C register
header is [sw/apy_rns_regs.h](sw/apy_rns_regs.h).

### Measured results

Figures at MACS = 16. `make test` writes them to `build/rns_top/results.txt`;
a figure's window runs from the job's first data R beat to its last data B
response.

| figure | target | measured | make target |
|---|---|---|---|
| BCONV lane utilization (cycles in which the lanes take a term), N = 4,096, S = 4, T = 8 | at least 85% | 98.5% | `make test` (`rns_fig_bconv`) |
| KSIP read-channel occupancy (cycles with an R beat), N = 4,096, D = 3, E = 8 | at least 85% | 99.8% | `make test` (`rns_fig_ksip`) |
| LINCOMB read-channel occupancy, N = 4,096, E = 8, two operands | at least 85% | 99.3% | `make test` (`rns_fig_lincomb`) |
| lane utilization over 16 back-to-back BCONV jobs, N = 1,024, S = 4, T = 8, three tables in rotation | at least 85% | 99.5% | `make test` (`rns_fig_bconv_stream`) |
| KSIP read-channel occupancy, N = 4,096, D = 16, E = 8 | reported beside | 97.0%; the a tiles of the first operation wait for key tiles freed by the b tiles | `make test` (`rns_fig_ksip_d16`) |
| KSIP and LINCOMB read-channel occupancy at a read latency of 200 cycles | reported beside | 61.1% and 60.4%; sixteen bursts of eight beats cover at most 128 of the 200 cycles | `make test` (`rns_fig_ksip_lat200`, `rns_fig_lincomb_lat200`) |
| RREADY held low, BCONV N = 4,096, S = 4 | at most 4S cycles a unit | 1,024 cycles over 64 units, exactly 4S a unit | `make test` (`rns_fig_bconv`) |
| constant-time pair, one job of each operation with other data and key words, manager-port handshakes and completion cycles | identical | identical (2,245 trace lines, 4 completions) | `make test` (`make rns-ct-compare`, `rns_ct_a`, `rns_ct_b`) |
| lines and branches of the RNS RTL covered by the Verilator runs | at least 90% each | counted with the other blocks' in `make coverage` (99.0% and 98.7% over the three blocks); every RNS file at or above 88.6% of lines and 82.4% of branches (the lane, whose lowest figures they are) | `make coverage` |
| RNS test-plan cover points (each operation at each MACS, every error, aborts with bursts in flight, RREADY held, waits for a slot and a fence, full stores, an end marker beside a write response) | every one hit | 27 of 27 | `make coverage` |
| proofs: read landing of the DMA, constant time, the lane's reducer at 12 bits | pass; a bounded proof states its depth | 29 of 29 tasks pass with no bound: the read landing by k-induction at three and four bursts in flight, constant time composed at the top (checked by a task of its own) from two-copy miters of the control unit, table store, tile buffer, key FIFO, output buffer, DMA and MAC array (at MACS = 8, 16 and 32 with its lanes and stores) by signal correspondence, the lane's stages from any state and its reducer for every accumulated V up to the 32-term bound | `make formal` |
| planted faults, 30 rows drawn across the RNS units | all killed, at most two waived over the whole table | 21 killed, 4 proved equivalent (`dv/mutants/equivalent.txt`), 5 left the table: 4 do not build, and the line of M53 (a compressor of the lane) went with the compressor module | `make mutants` |

Synthesis of MACS = 16 at 400 MHz at the ASAP7 slow corner (`make synth-rns`,
run on commit a04c58c) gives 300,578 cells (43,590 registers) besides the register-file macros of the
table store, tile buffer, key FIFO and output buffer. Every unit meets the
clock, and the estimate of the whole with layout wires meets it with 357 ps
to spare. Every reset pin is timed for recovery and removal as in the
engine. A lane
takes 13 cycles from its last term to its result, and a result is in the tile
buffer or output buffer 16 cycles after its operands are read.

| unit | cells | worst slack (ps) | reset registers | recovery (ps) | removal (ps) |
|---|---|---|---|---|---|
| control (rings, jobs, sequencer) | 29,422 | +243 | 938 | +2,420 | +48 |
| MAC array with its lanes | 241,994 | +487 | 417 | +2,428 | +57 |
| table store | 4,900 | +534 | 64 | +2,428 | +57 |
| tile buffer | 1,148 | +863 | 0 | none | none |
| key FIFO | 575 | +1,373 | 4 | +2,428 | +57 |
| output buffer | 353 | +1,785 | 12 | +2,428 | +57 |
| DMA | 16,367 | +88 | 289 | +2,420 | +48 |
| host registers | 5,790 | +1,088 | 1,350 | +2,420 | +48 |

Every unit is laid out at MACS = 16 from the same configuration and SDC as
the engine's blocks (`make pnr`, [doc/layout.rst](doc/layout.rst)). The MAC
array is past 40,000 cells at every MACS, so one lane is laid out alone and
the array's own logic as a block of its own, with the sixteen lanes cut out
and their pins made ports of the block. All nine blocks route every net with
no router violation, meet setup and hold at the slow (WC) and fast (BC)
corners at 400 MHz with their reset pins timed, and are proved equal to their
RTL (the array with its lanes as boxes compared at their pins). The figures
are from the `make pnr` of commit 443be53, and no RNS source has changed
since. Slacks are in ps.

| block | parameters | synthesis cells | setup WC | hold WC | setup BC | hold BC |
|---|---|---|---|---|---|---|
| control (rings, jobs, sequencer) | default | 27,800 | 694 | 57 | 1,143 | 26 |
| MAC lane | WIDTH = 32, GROUPS = 4 | 15,001 | 893 | 74 | 1,479 | 29 |
| MAC array around its lanes, with the modulus pipeline | MACS = 16, lanes as boxes | 8,984 | 1,131 | 60 | 1,636 | 27 |
| DMA | default | 16,428 | 619 | 74 | 1,082 | 34 |
| table store, 24 register-file macros | default | 4,922 | 1,101 | 76 | 1,536 | 36 |
| tile buffer, 16 register-file macros | MACS = 16 | 1,164 | 1,200 | 113 | 1,587 | 40 |
| key FIFO, 8 register-file macros | MACS = 16 | 568 | 539 | 92 | 1,226 | 30 |
| output buffer, 8 register-file macros | MACS = 16 | 361 | 1,287 | 82 | 1,650 | 26 |
| host registers | CORES = 1, LANES = 1, RNS words | 5,689 | 1,269 | 83 | 1,388 | 36 |

The synthesized netlist of MACS = 8 (191,341 cells) passes `rns_macs8` in
the simulator and, started from unknown state, leaves reset with every valid,
ready, irq and AXI handshake output known (`make gate-rns-test` and
`make gate-rns-reset`, both in `make gate`, run on commit 90f4771).

### Known issues

- Layout runs unit by unit, so a path between two units is timed in two
  halves against the port budgets and not whole. The paths between the
  control unit and the DMA (the DMA's request readies into the control unit
  and the ring engine's control-port command) have been among the narrowest
  of the estimate of the whole in `make synth-rns`. Laid out together
  outside `make pnr`, with the other units as boxes (43,419 cells,
  `make pnr-block PNR_BLOCK=apy_rns_ctrl_dma`, last run on commit a04c58c),
  the two units meet the clock with 609 ps to spare at WC, on a path from a boxed unit into the control
  unit, so neither path fails in layout. The proof of that block ended
  without an answer at the reset synchronizer, whose copies of the last
  stage find no partner in the reference, and no block of `make pnr` holds
  the synchronizer.
- Layout of the whole pipeline or of its top level has not been run, and no
  DRC or LVS deck beyond the router's own check.
- The RNS DMA's constant-time miter takes table words as public, because a
  run with each copy's own table beats did not finish, so the composed proof
  does not show timing independent of table words, which the interface
  specification states. The table store and MAC array tasks do show it for
  those units. The composition needs the top to have no combinational loop,
  which `make elab` checks (see the formal notes).
- The two-copy simulation of the whole block (`rns_ct_a`, `rns_ct_b`)
  covers four jobs at one traffic profile and MACS = 16, and `tb_rns_ct`
  runs the MAC array with its stores and the table store on random inputs,
  where few operations find their operands; they are simulations, not
  proofs.
- The lane proofs are at a width of 12 bits, and they take each product as
  the sum of its half-word partial products. The 32-bit lane is checked in
  simulation only (its unit testbench and the full-width property of its
  checker). Since the MAC array's one modulus pipeline feeds every lane, the
  lane proofs take the staged modulus and p' from a copy of that pipeline in
  their harness, so the carrying of p through the stages is checked in
  simulation only (the lane's checker).
- KSIP at D = 16 needs all 16 key tiles of the key FIFO for the first
  operation's b tiles, so the a tiles are read only as the b tiles are freed,
  which leaves gaps on the read channel: 97.0% occupancy against 99.8% at
  D = 3 (not a target case).
- One lane cycle per job is lost when an end marker reaches the operation
  queue in the last cycle of a two-cycle operation (MACS = 32, K = 1).
- The testbench cannot tell at the port which BCONV unit a cycle with RREADY
  low belongs to, so it checks the hold cumulatively, four cycles for each
  BCONV source tile that has landed, and a unit that holds longer after one
  that held less passes. The writes of a job after a read error may start at
  its first unit, because the specification does not bound how far reads run
  ahead of writes; they are checked as a prefix of the job's writes.

## Apiary-Mask

Apiary-Mask is the first-order masked polynomial-arithmetic block of the
family, for the secret-dependent polynomial work of lattice signing. It
holds every polynomial as two arithmetic shares modulo q and runs the
engine's kind of program on them: transforms, sums and differences share by
share, products as a masked product with a refreshed second operand, and
explicit REFRESH and UNMASK. Fresh masks come from Trivium keystreams keyed
from an external entropy port. The block has its own register port, rings,
interrupt, AXI4 manager port and entropy input (top `apy_msk_top`), and is
usable without the engine.

```
        AXI4-Lite                                     AXI4 256-bit manager
            |                                                  |
   +--------v--------+  descriptors, completions  +------------v-----------+
   | host registers  |<-------------------------->| DMA: read and write    |
   | control: rings, |                            | halves, share 0 first  |
   | jobs, keying    |                            +--+-------------+-------+
   +--------+--------+                      share 0  |     share 1 |
       jobs |                                        |             |
   +--------v----------------------------------------v-------------v-------+
   | masked core: sequencer -> compute pipeline                            |
   |   share-0 scratchpad                      share-1 scratchpad          |
   |   masked lanes: share-0 lane, cross unit, share-1 lane  <- twiddles   |
   +--------------------------------^--------------------------------------+
                                    | masks
                             +------+------+
                             |  mask unit  |<--- entropy port
                             +-------------+
```

This is version 0.1 (`CONFIG` version field 0x01): the block is built and
runs its tests at the top level, with the gaps listed under *Known issues*.

### Features

- LANES = 1, 2 (default) or 4 masked lanes, one clock, one active-low reset.
- NTT and INTT (complete transforms, N = 64 to 4,096, any odd q below 2^31),
  PADD, PSUB, PMUL, REFRESH, UNMASK, and HLOAD and HSTORE of one share (a
  public polynomial) or two.
- Share-separated datapath: a scratchpad, a lane and a write-back path per
  share; the two shares meet only in the cross unit's registered, freshly
  masked sums and in UNMASK; the cross unit's and the UNMASK operand's
  registers hold zero outside their modes.
- 2 x LANES Trivium streams of 64 bits a cycle, masks reduced with the taking
  job's modulus, so the lanes never wait for masks. Keying from the entropy
  port after reset, after `RESEED_INTERVAL` jobs and after any started job
  that did not end OK.
- DMA with sixteen bursts in flight, share 1 of a load or store only after
  share 0, and every shared buffer entry cleared when it is consumed.
- The engine's sequencer, address generator, scratchpad, twiddle store,
  compute pipeline, lanes, host registers and ring engine, reused with
  parameters.

The behaviour at the ports is specified in
[doc/msk_interface.rst](doc/msk_interface.rst), the design is explained in
[doc/msk_architecture.rst](doc/msk_architecture.rst), its verification in
[doc/msk_verification.rst](doc/msk_verification.rst), and the C register
header is [sw/apy_msk_regs.h](sw/apy_msk_regs.h).

### Measured results

Figures at LANES = 2. `make test` writes them to `build/msk_top/results.txt`.
The testbench sees only the ports, so a figure is taken from completion cycle
counts: a job is run with and without the measured instructions on host
memory of one fixed latency, and the figure is the lanes' work in those
instructions over the cycles they added. Where the added instructions overlap
work the job already had, the figure can pass 100%: it then says that the
added instructions cost no more cycles than their lane work, not what share of
cycles the lanes were busy.

| figure | target | measured | make target |
|---|---|---|---|
| masked forward NTT, N = 1,024, lane utilization | at least 85% | 93.7% (2,560 cycles of lane work in 2,733 added cycles) | `make test` (`msk_fig_ntt`) |
| two masked forward NTTs interleaved, N = 256 | at least 85% | 98.8% (1,024 in 1,036 added cycles) | `make test` (`msk_fig_pair`) |
| masked PMUL, N = 1,024, coefficients a lane a cycle | at least 85% | 95.5% (512 in 536 added cycles) | `make test` (`msk_fig_pmul`) |
| masked HSTORE, N = 4,096, write beats a cycle from first AW to last B, host memory answering at once | none | 0.796 (1,024 beats in 1,286 cycles) | `make test` (`msk_fig_store`) |
| cycle count of one program with different secrets and different entropy | identical | identical | `make test` (`msk_timing`) |
| two runs of one four-job script with reseeds, different shares and different entropy words: every manager-port and entropy handshake, register answer apart from read data, interrupt edge and completion, cycle by cycle | identical | identical over 11,140 trace lines (3,315 manager-port handshakes, 100 entropy words, 4 completions); each of three planted data-dependent stalls makes it fail | `make msk-ct-compare` |
| top-level tests against the model, LANES = 2 and 4, six of them at LANES = 1 | pass, the same trace in both simulators | 66 of 66 pass in the simulator and in Verilator, traces equal | `make test` (`make msk-top`) |
| model checks: eSTREAM Trivium vectors, exact mask reduction, share sums against the engine's model for every operation and random programs, output distribution (chi-square at q = 17), masks left to timing | pass | 28 of 28 | `make test` (`make msk-model`) |
| unit testbenches: Trivium, mask reduction, mask unit (LANES = 2 and 4), seed buffer, cross unit, masked lane in every mode, the DMA's cuts after bus errors, and a smoke test of the whole block | pass in both simulators | 8 of 8 | `make test` (`make msk-unit`) |
| proofs: mask reduction against floor(x * q / 2^16) at 8 bits; the masked lane's mode registers; both output shares of every mode at 12 bits against the specification; that the shares sum to the unmasked result; share separation of the masked lane in both directions; share order and clearing of the DMA's shared path; constant time of the block composed from miters of its units, the target ports at the block's landing depth of 272 | pass; a bounded proof states its depth | 36 of 36: the reduction by a run of depth 4 from a free state, which covers every cycle of its three-stage pipeline; the others for all time (see known issues for the widths, stand-ins and the DMA proof's command sizes) | `make formal` |
| planted faults, 30 rows drawn across the Mask units | all killed, at most two waived over the whole table | 24 killed, 5 left the table (M82, M83 and M85 because slang refuses them in the block, M76 because its line went with the write half's single busy term, M74 because its line went when the read half's request stopped feeding the walker's next state), 1 neither killed nor proved (M81, known issues) | `make mutants` |

### Synthesis

Synthesis of LANES = 2 at 400 MHz at the ASAP7 slow corner
(`make synth-msk`, run on commit 4672f44, whose RTL is that of this release)
gives 366,679 cells (71,029 registers), of which 126 are
register-file macros: 48 in each share's scratchpad and 15 in each share's
target port, which holds sixteen read bursts. The estimate of the whole with
layout wires meets the clock with 349 ps to spare, and every unit meets it.
Every reset pin is timed for recovery and removal as in the engine.
The control unit's descriptor queue shifts toward a fixed head register, so
every decision on the head starts at a flop. Before, a read pointer chose the
head from a FIFO and fanned out to the completion queue: the unit missed the
clock by 91 ps, by 75 ps once the descriptor checks moved to the queue's
input, and by 184 ps once the larger DMA lengthened the estimated wires. The lane and cross-unit rows count both
masked lanes, the Trivium and reduction rows all four mask streams, and a
"rest" row is the logic of a unit outside the units listed with it.

| unit | cells | worst slack (ps) | reset registers | recovery (ps) | removal (ps) |
|---|---|---|---|---|---|
| masked lanes, rest (refresh and join stages) | 7,636 | +468 | 20 | +2,428 | +57 |
| engine lanes, two in each masked lane | 60,800 | +660 | 204 | +2,428 | +57 |
| cross units | 50,100 | +491 | 48 | +2,428 | +57 |
| compute pipeline | 21,938 | +832 | 963 | +2,428 | +57 |
| sequencer | 11,766 | +267 | 369 | +2,428 | +57 |
| scratchpads | 6,706 | +1,519 | 16 | +2,428 | +57 |
| twiddle store | 55,905 | +882 | 22 | +2,428 | +57 |
| target ports | 26,486 | +244 | 204 | +2,420 | +48 |
| core, rest | 1,735 | +1,406 | 141 | +2,428 | +57 |
| control | 15,175 | +57 | 623 | +2,420 | +48 |
| mask unit, rest | 1,019 | +1,304 | 4 | +2,428 | +57 |
| Trivium streams | 6,236 | +946 | 0 | none | none |
| seed buffer | 2,061 | +1,201 | 15 | +2,420 | +48 |
| mask reductions | 30,916 | +625 | 12 | +2,428 | +57 |
| DMA, rest | 3,422 | +354 | 717 | +2,428 | +57 |
| DMA read half | 21,868 | +191 | 406 | +2,428 | +57 |
| DMA write half | 36,836 | +239 | 722 | +2,420 | +48 |
| host registers | 6,053 | +930 | 1,350 | +2,420 | +48 |

The engine's compute pipeline and sequencer, which take parameters for this
block, meet the clock when each is synthesized alone at the engine's
defaults (`make synth-unit UNIT=apy_exec UNIT_PARAMS="LANES 4"` and
`make synth-unit UNIT=apy_seq`): +996 ps with 29,421 cells and +391 ps with
11,722 cells.

### Layout

Every unit is laid out at LANES = 2 from `rtl/msk.f` with the same
configuration and SDC as the engine's blocks (`make pnr`,
[doc/layout.rst](doc/layout.rst)). The list holds the block's own units and
the engine units to which the block gives parameters of its own. The
scratchpad and the engine lane keep their engine defaults, so the engine's
rows stand for them. Three units are past 40,000 cells with their parts in
`make synth-msk`: a masked lane with its engine lanes and cross unit (59,268
cells), the mask unit with its four reductions (40,232) and the twiddle store
at LANES = 2 with its two multipliers (55,905). Those parts are boxes in
their unit and are laid out alone. The core and the DMA are laid out around
their units as boxes. All fifteen blocks route every net with no router
violation, meet setup and hold at the slow (WC) and fast (BC) corners at
400 MHz with their reset pins timed, and are proved equal to their RTL, the
boxes compared at their pins. The rows are from the `make pnr` of commit
443be53, but for the sequencer (`make pnr-block` on a04c58c), the DMA's
write half (on 9a474bf) and the DMA's read half and own logic (on 4672f44).
Every other Mask block's RTL is the same in its run and in this release, and
so is the write half's. Slacks are in ps.

| block | parameters | synthesis cells | setup WC | hold WC | setup BC | hold BC |
|---|---|---|---|---|---|---|
| masked lane, refresh and join stages | engine lanes and cross unit as boxes | 3,829 | 468 | 58 | 1,004 | 25 |
| cross unit | default | 25,543 | 1,214 | 50 | 1,661 | 23 |
| mask unit with Trivium streams and seed buffer | LANES = 2, reductions as boxes | 9,308 | 1,609 | 66 | 1,808 | 27 |
| mask reduction | default | 7,798 | 1,148 | 78 | 1,598 | 37 |
| DMA read half | LAND_W = 9, as in the block | 18,669 | 965 | 59 | 1,252 | 26 |
| DMA write half | default | 36,679 | 906 | 69 | 1,237 | 30 |
| DMA, rest | halves as boxes | 3,499 | 456 | 79 | 991 | 38 |
| control | default | 15,759 | 821 | 39 | 1,192 | 20 |
| core, rest | LANES = 2, units as boxes | 1,789 | 1,168 | 56 | 1,339 | 31 |
| host registers | CORES = 1, LANES = 2, Mask words | 5,757 | 1,271 | 85 | 1,390 | 35 |
| sequencer | MASKED = 1 | 11,561 | 645 | 58 | 1,368 | 26 |
| compute pipeline | LANES = 2, SHARES = 2, LANE_STAGES = 11, LANE_LEAD = 4 | 23,078 | 1,433 | 52 | 1,758 | 24 |
| target port, 15 register-file macros | RX_DEPTH = 272 | 13,541 | 518 | 53 | 1,319 | 25 |
| twiddle store | LANES = 2, multipliers as boxes | 33,824 | 1,100 | 80 | 1,590 | 36 |
| Montgomery multiplier | default | 11,588 | 1,236 | 79 | 1,643 | 35 |

The synthesized netlist of LANES = 2 (351,649 cells) passes `msk_smoke` in
the simulator and, started from unknown state, leaves reset with every valid,
ready, irq and AXI handshake output known (`make gate-msk-test`,
`make gate-msk-reset`, both in `make gate`, run on commit 90f4771 with
the same netlist size as on 4672f44).

### Known issues

- The control unit's slack in `make synth-msk` moves with changes elsewhere
  in the block, although its path lies wholly inside the unit (from
  `queue_count_q` to the ring engine's `write_q`): +57 ps on the tree of this
  release, but between -136 and +169 ps in runs of nearby trees whose
  changes were in the DMA alone. The mechanism was not found. The unit is
  laid out alone with 821 ps to spare at WC.
- Stores run at about 0.8 beats a cycle (`msk_fig_store`): a write burst's
  beats are read from its share's scratchpad through the target port, whose
  few read entries bound the rate. No target is set for it.
- The block is laid out and proved unit by unit only. A path from one unit
  into another is timed in two halves against the port budgets. The flat
  netlist of `make gate-msk-synth` meets the clock by 14 ps in synthesis's
  estimate, on a path inside the sequencer's issue stage. The command path
  from the sequencer into the DMA, the latest of earlier netlists, was laid
  out whole (`make pnr-block PNR_BLOCK=apy_msk_seq_dma` on commit 4672f44,
  52,490 cells, setup at least +186 ps at WC, on a path from a boxed unit
  into the sequencer), but the proof of that block ended without an answer
  at the reset synchronizer, whose copies of the last stage find no partner
  in the reference. Other paths between units
  are not laid out whole. The gate-level run covers one test at LANES = 2.
- Share separation is proved for the masked lane (`msk/share`), and share
  order and clearing for the DMA's shared path (`msk/dma_share`) with
  commands of the sequencer's two smallest sizes (N = 64 and 128), data
  words cut to one bit, and the target ports taken to answer asks in order.
  The proof covers stores of two or more beats only: in a one-beat store of
  two shares, the ask for share 1 of the beat directly follows the ask for
  share 0 of it (task `asks` with one-beat stores allowed), and whether W
  then takes both back to back was not checked. The sequencer issues no
  store shorter than eight beats. The compute pipeline
  and the per-share wiring of scratchpads and target ports rest on the
  testbench's shadow tags and the DMA's checker.
- The constant-time proof of the block assumes that the DMA passes program
  and seed beats on unchanged. Its target ports are proved at the block's
  landing depth of 272 (`msk/port`) with a RAM model that keeps one watched
  row, an argument given in the formal proofs document (*Apiary-Mask*,
  *Constant time*).
- The 12-bit proofs of the masked lane take its four Montgomery multipliers as
  stand-ins (the engine's 12-bit multiplier proofs cover the multiplier
  alone). The lemmas that the two shares sum to the unmasked result ran at
  12 bits for REFRESH and UNMASK only, at 6 bits for PADD, PSUB and SCALE,
  5 bits for CT and GS and 4 bits for PMUL; at wider moduli they did not
  finish. The unit testbench checks the same sums at 32 bits.
- Planted fault M81 (the reset value of the job-slot identifier in the
  control unit) survives every Mask test. It is not equivalent: it swaps the
  job_id of every job, so when both jobs in the core belong to an aborting
  ring the DMA serves their aborts in the other order. Each abort waits only
  for its own job's traffic, so both orders end, and they differ only in
  when the two ABORTED completions are written (three cycles apart in
  `msk_abort_next_job`). The specification leaves that timing open, so no
  test written from it can tell them apart. It stands in
  `dv/known_failures.txt`.
- Where the masks a job takes are left to timing (masked jobs of several
  rings side by side, masks after a seed or later program error whose start
  is open, jobs that may not be fetched before their ring stops), the
  testbench checks the masked outputs by range and share sum and the entropy
  words by a lower bound, and everything else bit for bit. The model still
  refuses a store that may issue before a bus error returns while its data
  is left to timing, a program or seeds that an earlier job may still write,
  and a public load of one share whose masks timing decides, so those cases
  are not tested. Where two instructions of a job may fail, the completion's
  index is left open, as the specification leaves it.
- `msk_bus_error_next_job` aims at a job whose program read reaches the DMA
  before its own seed read while the DMA still holds the error flag of the
  job before it with the same `job_id`. In every round the seed read came
  first, so the test does not reach that order. The DMA keeps the flag per
  generation for that case, which the DMA's checker follows. The model completes a seed
  error beside an illegal first instruction as BUS_ERROR at index 0, but no
  top-level test runs that case.
- The constant-time harness of the compute pipeline and its stand-in in the
  Mask proofs (`dv/formal/msk/ct`) repeat the engine's, which are fixed to
  one share; a share-count parameter on the engine's would serve both. The
  target port's miters and FIFO stand-in in `dv/formal/msk/port` repeat the
  engine's in `dv/formal/ct` but for the landing depth and the one-row RAM
  model, and a depth parameter on the engine's would serve both. The
  Mask testbench's trace module repeats the engine trace's completion lookup.
- The register port's B and R valids are gated by reset in `apy_msk_top`,
  beside the host registers, where the engine's register file already gates
  its readies. Gating them inside `apy_host_regs` would serve all three
  blocks, but changes the engine's and RNS's register files, whose layout
  and equivalence figures above would then need a new run.
