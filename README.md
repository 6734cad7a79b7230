# Apiary-NTT

Apiary-NTT is a lattice-cryptography offload engine in SystemVerilog. Host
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
- Eight rings with descriptor prefetch, completion entries reserved at fetch,
  completions with a phase bit, per-ring abort, interrupt, context release.
- Key memory of 4,096 lines in sixteen banks with owner tags, zeroed faulting
  reads, dropped foreign writes, reset and release sweeps.
- AXI4 manager with sixteen bursts in flight, read data interleaved across IDs,
  out-of-order write responses, 4 KiB-safe INCR bursts, clean abort.

The behaviour at the ports and registers is specified in
[doc/interface.rst](doc/interface.rst), the design is explained in
[doc/architecture.rst](doc/architecture.rst), and the C register header is
[sw/apy_regs.h](sw/apy_regs.h).

## Building and testing

The test command is `make test`. `.ci/run` installs what the checks need and
runs `make lint`, `make test`, `make elab` and `make mutants`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | the reference model's own checks, the lane and address generator unit tests, and every top-level test in the simulator and in Verilator |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point coverage of the Verilator runs of `make test` |
| `make formal` | the SymbiYosys proofs and the constant-time miter in simulation |
| `make mutants` | planted faults from `dv/mutants/table.tsv`, each run against its test |
| `make model` | the Murphi models of the network and key bank (outside CI) |
| `make synth` | synthesis and timing of the default build at the ASAP7 slow corner (outside CI) |

The simulator, synthesis, layout and equivalence tools are named only in
[tools/](tools/README.rst).

## Measured results

Figures of the default build (CORES = 8, LANES = 4) unless the row says
otherwise. `make test` writes them to `build/top/results.txt`.

| figure | target | measured | make target |
|---|---|---|---|
| butterfly utilization, forward NTT, N = 1,024 | at least 85% | 90.1% (1,280 issue cycles over 1,420) | `make test` |
| the same at LANES = 2 (one core) | reported beside | 94.8% | `make test` (`job_n1024`) |
| utilization, two NTTs interleaved, N = 64 | at least 60% | 65.8% (96 over 146) | `make test` (`perf_pair_n64`) |
| the same at LANES = 2 (one core) | reported beside | 80.8% | `make test` (`interleave_pairs_l2`) |
| the same two figures at LANES = 8 (one core) | reported beside | 69.4% for a forward NTT at N = 1,024 beside a load that steals 30 cycles (81.4% for an INTT alone); 36.9% for two NTTs at N = 64 whose second starts 17 cycles late | `make test` (`lanes8_mixed`, `interleave_pairs_l8`) |
| cores busy, 64 jobs across the rings, keys resident | at least 90% | 96.0% | `make test` (`multicore_c8`) |
| seed wait of a job promoted behind a loading job on another modulus (design-review case 8) | none | 0 cycles for 4 of 4 jobs | `make test` (`dr8_back_to_back`) |
| cores busy, N = 4,096 with a new modulus per job (design-review case 9) | reported | 96.6%; promoted jobs waited 0 cycles for seeds | `make test` (`dr9_new_modulus`) |
| host port read rate with one core transforming and every core loading (design-review case 10) | reported beside the same loads alone | 0.825 against 0.848 beats a cycle; lowest core 0.109 beats a cycle, above the review's failure level of 1/17 | `make test` (`dr10_load_during_ntt`) |
| lane idle cycles spent on seeds, N = 64 job then N = 4,096 on a new modulus (second review case 6) | none | 0 of 1,029 | `make test` (`sr6_small_then_large`) |
| unloaded key read latency, request handshake to second response flit | at most 8 cycles | 8 cycles | `make test` |
| constant-time pair, manager-port handshakes and completion cycles | identical | identical | `make test` (`ct_a`, `ct_b`) |
| lines and branches of the RTL covered (builds of one and two cores), test-plan cover points | at least 90% each, every cover point | 99.5% of lines, 98.3% of branches, 31 of 31 cover points | `make coverage` |
| proofs: Montgomery reducer at 12 bits, constant-time miter, key isolation, network order and head-flit bound | pass; a bounded proof states its depth | 17 of 17 tasks pass: the core miter to depth 9, key isolation to depths 8 and 11, the multiplier complete at depth 10, the others unbounded | `make formal` |
| planted faults | all killed, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Murphi models of the network and key bank | no error, under five minutes each | no error; 392,755 and 1,099,733 states | `make model` |

Synthesis of the default build at 400 MHz at the ASAP7 slow corner
(`make synth`) gives 2,145,321 cells (461,417 registers) besides the RAM
macros. After two rounds of pipelining, ten units meet the clock and four miss
it; the estimate of the whole with layout wires misses by 217 ps:

| unit | cells | worst slack (ps) |
|---|---|---|
| lane | 345,760 | -377 |
| compute pipeline | 234,128 | +708 |
| sequencer | 95,376 | +331 |
| scratchpad | 26,824 | +946 |
| twiddle store | 508,360 | -298 |
| mover | 102,544 | +454 |
| key port | 142,492 | +90 |
| network | 239,297 | -51 |
| key memory | 355,923 | +138 |
| DMA | 61,602 | -133 |
| dispatcher | 17,213 | +272 |
| host registers | 6,608 | +736 |

## Known issues

Each line names a gap and its reason. Tests that fail stay in the suite and
are listed in `dv/known_failures.txt`.

- Timing at 400 MHz is not met in synthesis after two attempts (`make synth`,
  table above). The lane and the twiddle store miss by 377 and 298 ps, both at
  the register after the first 16 x 16 partial products of the Montgomery
  multiplier. Timed with pin loads only, those paths meet with 302 and 381 ps
  to spare, so the miss is the wire estimate of a 2.1 million cell netlist.
  Meeting it needs another multiplier stage, which changes the lane latency.
  The DMA misses by 133 ps on its landing-credit path, from the issue stage's
  credit take through the issue arbiter and the reserved-length select to the
  read path's destination address; a fix computes each core's credit count
  with and without its reserved length ahead of arbitration. The network
  misses by 51 ps at a request-plane arbiter's last-winner register; the same
  unit met by 47 ps in the run before the mover's landing buffer moved to RAM,
  so the figure moves with the netlist around it.
- Layout (`make pnr`), equivalence of netlists to the RTL and the gate-level
  run from unknown state have not been run.
- Synthesis runs with its memory limit raised to 16,384 bits. It was raised
  for the mover's landing buffer, which now sits behind the RAM wrapper; no
  run has checked whether another array still needs it.
- The dispatcher keeps one control command (descriptor read or completion
  write) in flight, which costs two host round trips per job. Cores busy still
  measures 96.0%.
- Verilator runs only the tests whose build has at most two cores, because
  its compile time at eight or sixteen cores is long (over 30 minutes at 16
  cores on a loaded machine). At eight cores the two simulators were seen to
  differ by a few cycles on one seed, which points at testbench ordering and
  has not been traced.
- Coverage counts only code that the one- and two-core builds elaborate.
- A job started on an idle core can wait for its own seeds, because their
  fetch is served at lower priority behind the job's own HLOAD. In
  `dr9_new_modulus` one job of eight waited 37 cycles. Jobs promoted from
  pending never waited.
- The proofs are bounded where `doc/formal.rst` says so: the core's
  constant-time miter to depth 9 from reset, key isolation behind the network
  to depth 8 and at the bank alone to depth 11, both starting after the reset
  sweep. The constant-time miter never reaches the RAM part of the mover's
  landing FIFO at that depth.
- The key bank's sweep reads the release context from its port in every
  cycle, so the key memory must hold it for the whole sweep (asserted in the
  bank's checker).
- Utilization at LANES = 8 is below the default build's targets (see the
  table); the targets are stated for the default build.
- Two planted faults are waived with reasons in `dv/mutants/waived.txt`.
- Test harnesses repeat code: the constant-time miter's formal harness and
  its simulation testbench share their stimulus by copy, and so do the two
  key-isolation harnesses.
