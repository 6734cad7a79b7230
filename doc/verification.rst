Verification plan
=================

The block is checked against one transaction-level reference model written in
NumPy from the interface specification by verifiers who did not read the RTL.
The model writes, for every top-level test, the host memory image, a register
script and the list of every host-memory write the block must make. The
SystemVerilog testbench drives the register script through an AXI4-Lite
driver, serves the manager port from a behavioral host memory with random
latency, read data interleaved across IDs, out-of-order write responses,
backpressure and error injection, and checks every write beat and completion
record bit for bit. How the model and the testbench work is described in
*Reference model* and *Top-level testbench*.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
     - Run by
   * - model transforms against galois's NTT with negacyclic twists, INTT
       round trip, PMUL and BASEMUL against polynomial products
     - ``dv/model/test_model.py``
     - ``make test``
   * - lane against an independent modular computation in every mode,
       twiddle store against a direct product of seeds
     - ``dv/unit/lane``
     - ``make test`` (simulator and Verilator)
   * - address generator: every N, LANES and layer, no bank conflict, every
       pair once per layer, twiddles in one aligned group
     - ``dv/unit/agen``
     - ``make test`` (simulator and Verilator)
   * - top-level tests against the model (below)
     - ``dv/tb``, ``dv/tests/cases``
     - ``make test``
   * - handshakes, FIFOs, credit counters, invariants as concurrent SVA
     - ``dv/bind``
     - every simulation
   * - AXI4 and AXI4-Lite protocol rules
     - ``dv/tb/tb_axi_sva.sv``, ``dv/tb/tb_axil_sva.sv``
     - every top-level test
   * - planted faults
     - ``dv/mutants``
     - ``make mutants``
   * - network credit protocol and key bank pipeline
     - ``dv/murphi``
     - ``make model`` (outside CI)
   * - key bank: sweep against reads and writes at every offset around the
       sweep step, retagging writes against reads, latency of hits and faults
     - ``dv/unit/keybank``
     - ``make test`` (simulator and Verilator)
   * - FIFO on the RAM wrapper against the flop FIFO, cycle for cycle
     - ``dv/unit/fifo_ram``
     - ``make test`` (simulator and Verilator)
   * - Montgomery reducer, constant-time miter, tag isolation, network order
       and progress, each unbounded or complete (*Formal proofs*)
     - ``dv/formal``
     - ``make formal``

Every unit and top-level test runs in the simulator and in Verilator under
``make test``, at every build the tests use (one core at two, four and eight
lanes, and two, four, eight and sixteen cores at the lanes of their tests).
``VERILATOR_MAX_CORES`` can leave the larger builds out of Verilator, whose
compile time grows with the core count. A test must end on the same cycle and
give the same manager-port trace in both simulators, or it fails, because two
correct simulators can only disagree where the testbench or the RTL has a
race.

The testbench keeps its own processes out of such races. The register script
and host memory both wake on the rising edge, and no simulator promises which
of them runs first. A request of the script to host memory (profile, hold,
release, watch or abort) therefore takes effect on host memory's next edge
whichever ran first, and a testbench register is read at the falling edge.

Continuous integration
----------------------

CI (``.ci/run``) installs what the checks need, writes the vectors, and then
runs ``make -k -j N ci`` with N as ``nproc`` reports it. Every step of CI is
a make target of its own, listed in ``LINT_STEPS``, ``TEST_STEPS`` and
``CHECK_STEPS`` in the Makefile:

- lint, one step per shipped build of the engine (``lint-8-4`` and so on),
  ``lint-rns`` and ``lint-msk``
- the parts of ``make test`` (``top``, ``unit``, ``rns-top``, ``top-random``,
  ``rns-top-random``, ``ct-compare``, ``rns-ct-compare``, ``model-test``,
  ``perf``, ``rns-perf``, ``msk-model``, ``msk-top``, ``msk-top-random`` and
  ``msk-perf``)
- ``formal``, ``mutants``, ``elab`` and ``coverage``

``ci`` has one prerequisite for each step, which runs the step's target in a
sub-make with its output in ``build/ci/<step>.log`` and writes its exit
status, wall, user and system seconds to ``build/ci/<step>.step``. A step
that reads the results of others waits for them (``CI_AFTER_perf``,
``CI_AFTER_rns-perf`` and ``CI_AFTER_coverage``), and the sub-make is told
not to run them again. ``top`` and ``formal`` are started first, because
they take longest. Because of ``-k``, a failed step stops only the steps that
wait for it. At the end the log of every failed step is printed, and any
failed or skipped step fails the run. The closing lines give each step's
result, its wall and processor seconds, and the time of the whole run.

Processors are shared through make's job server, so that the processes and
threads at work never outnumber the processors. A running target holds one
slot, and whatever a step runs beside its first process takes a slot of its
own:

- ``dv/run_top.py`` takes a slot for every simulator batch, Verilator build
  and Verilator run. A build compiles with as many jobs as it finds slots
  free at its start, at most ``VERILATOR_BUILD_JOBS`` (2).
- ``dv/formal/run.sh`` starts a proof once it holds one slot, and gives it
  a second where the proof runs two solver processes (smtbmc's base case and
  induction step, the fourth column of ``dv/formal/proofs.txt``) and a slot
  is free at that moment; otherwise the two run one after the other. sby
  itself never sees the server and runs with exactly the slots it was
  given. When sby leased its second slot from the server, proofs that held
  every slot between them could each wait for another until their time
  limits, and a proof that waited for its second slot while holding its
  first stopped the proofs behind it.
- The unit tests and lint are a target per unit and per build, so they run
  side by side under the same server. The compile make of a Verilator build
  that is given one job joins the server as well.
- Every simulator run goes through the simulator's batch mode on one thread
  (``tools/``). A batch compiles a build once for up to four of its tests
  and runs them one after the other on one processor, where a lone
  simulator run kept two threads busy, and more by default.

Verilator runs the top-level tests of the builds of up to eight cores
(``VERILATOR_MAX_CORES``), and only those are compared between the two
simulators in CI. The sixteen-core build runs in the simulator alone. Its
model took 1,614 s of processor time to compile in the two-processor run
below, about a sixth of the whole, and line, branch and cover-point coverage
is the same without it: over the per-test coverage data of that run, leaving
out its three sixteen-core tests gives 99.4% of lines (3,688 of 3,710), 98.5%
of branches (1,668 of 1,694) and 32 of 32 cover points, as with them. Leaving
out the eight-core build as well would lose two branches (98.3%), so it
stays. ``make test VERILATOR_MAX_CORES=16`` compares the sixteen-core build
too. The sixteen-core Verilator model is then compiled at ``-O0``
(``VERILATOR_LARGE_COMPILER_FLAGS``) and the others at ``-O1``. At two cores
``-O0`` took 172 processor seconds to compile against 292 at ``-O1``, but
``multicore_c2`` then ran in 21 s instead of 3 s, so only the largest model,
with three tests, is worth compiling at ``-O0``.

Hierarchical Verilation was not tried. Every core is built with its own
``CORE_ID``, so a hierarchical block per core would still be compiled once
for each core, and the testbench and the performance monitors reach into the
sequencer and the compute pipeline by hierarchical names, which a
hierarchical block does not allow.

A block adds its steps as one line each, appended to ``LINT_STEPS``,
``TEST_STEPS`` or ``CHECK_STEPS``, its coverage data to ``COVERAGE_DATA`` in
``dv/coverage/coverage.mk``, and its proofs as lines of
``dv/formal/proofs.txt``. Its top-level runs use ``TOP_RUN`` as ``rns-top``
does, so that they take their slots in the same way.

The first attempt at fitting CI was the job server, the simulator's batch
mode and the proofs restructured to keep their margins (*Formal proofs*). A
run of ``.ci/run`` of that tree, before the RNS constant-time proofs and
tests, the Mask block and the leaner Verilator set were added, on a clean
clone with an empty HOME, confined to two processors
(``taskset -c 0,1``), passed in 5,928 s (98 minutes 48 seconds).
Other work shared the eight-processor machine throughout, at load averages of
3 to 38, so the steps took about 1.6 processors on average, 9,339 processor
seconds in all. Every step passed. Coverage came out as before the change of
schedule: 99.4% of lines (3,688 of 3,710), 98.5% of branches (1,668 of
1,694), 32 of 32 cover points and 13 of 13 other cover properties. The
longest proofs took 877 s (``landing_wide``, limit 1,500 s) and 456 s
(``mover``, limit 1,200 s).

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall (s)
     - Processor (s)
     - Processors
   * - ``top``
     - pass
     - 5,883
     - 5,804
     - 1.0
   * - ``formal``
     - pass
     - 2,793
     - 1,826
     - 0.7
   * - ``unit``
     - pass
     - 896
     - 694
     - 0.8
   * - ``rns-top``
     - pass
     - 594
     - 523
     - 0.9
   * - ``top-random``
     - pass
     - 41
     - 39
     - 1.0
   * - ``rns-top-random``
     - pass
     - 3
     - 3
     - 1.0
   * - ``ct-compare``
     - pass
     - 11
     - 11
     - 1.0
   * - ``model-test``
     - pass
     - 23
     - 21
     - 0.9
   * - ``perf``
     - pass
     - 0
     - 0
     - 0
   * - ``rns-perf``
     - pass
     - 0
     - 0
     - 0
   * - ``mutants``
     - pass
     - 184
     - 181
     - 1.0
   * - ``elab``
     - pass
     - 3
     - 3
     - 1.0
   * - ``coverage``
     - pass
     - 3
     - 3
     - 1.0
   * - ``lint-8-4``
     - pass
     - 47
     - 46
     - 1.0
   * - ``lint-1-2``
     - pass
     - 8
     - 7
     - 0.9
   * - ``lint-2-2``
     - pass
     - 11
     - 11
     - 1.0
   * - ``lint-4-8``
     - pass
     - 39
     - 38
     - 1.0
   * - ``lint-16-4``
     - pass
     - 104
     - 103
     - 1.0
   * - ``lint-rns``
     - pass
     - 27
     - 26
     - 1.0


The second attempt left the sixteen-core build out of Verilator (above). A
run of ``.ci/run`` of the tree as it landed (later commits changed documents
only), with the RNS constant-time proofs and tests and the Mask block in, on
a clean clone with an empty HOME and all eight processors, passed in 878 s
(14 minutes 38 seconds), 6,316 processor seconds in the steps (6,363 with the
set-up). Little else ran on the machine. That tree was not run confined to
two processors. Its work is 53 minutes of two processors, and at the 1.6
processors the first run kept busy while sharing the machine it would take
about 66 minutes. Its longest step, ``top``, holds 3,086 processor seconds. Coverage over the three blocks
was 99.0% of lines (4,263 of 4,306), 98.6% of branches (1,960 of 1,988), 59
of 59 cover points and 25 of 27 other cover properties (the Mask testbench's
``cover_msk_reads_16`` and ``cover_msk_reset_with_reads``, see the README's
known issues). The longest proof took 109 s (``noc`` ``order``). Make
reported one job-server slot not given back at the end of the run, which has
not been looked into.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall (s)
     - Processor (s)
     - Processors
   * - ``top``
     - pass
     - 849
     - 3,086
     - 3.6
   * - ``formal``
     - pass
     - 744
     - 1,256
     - 1.7
   * - ``unit``
     - pass
     - 596
     - 759
     - 1.3
   * - ``rns-top``
     - pass
     - 406
     - 404
     - 1.0
   * - ``top-random``
     - pass
     - 30
     - 29
     - 1.0
   * - ``rns-top-random``
     - pass
     - 3
     - 2
     - 0.7
   * - ``ct-compare``
     - pass
     - 9
     - 8
     - 0.9
   * - ``rns-ct-compare``
     - pass
     - 2
     - 2
     - 1.0
   * - ``model-test``
     - pass
     - 16
     - 15
     - 0.9
   * - ``perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``rns-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-model``
     - pass
     - 5
     - 5
     - 1.0
   * - ``msk-top``
     - pass
     - 301
     - 327
     - 1.1
   * - ``msk-top-random``
     - pass
     - 9
     - 6
     - 0.7
   * - ``msk-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``mutants``
     - pass
     - 177
     - 176
     - 1.0
   * - ``elab``
     - pass
     - 3
     - 2
     - 0.7
   * - ``coverage``
     - pass
     - 2
     - 2
     - 1.0
   * - ``lint-8-4``
     - pass
     - 43
     - 41
     - 1.0
   * - ``lint-1-2``
     - pass
     - 9
     - 8
     - 0.9
   * - ``lint-2-2``
     - pass
     - 11
     - 11
     - 1.0
   * - ``lint-4-8``
     - pass
     - 37
     - 37
     - 1.0
   * - ``lint-16-4``
     - pass
     - 91
     - 90
     - 1.0
   * - ``lint-rns``
     - pass
     - 23
     - 22
     - 1.0
   * - ``lint-msk``
     - pass
     - 29
     - 28
     - 1.0


A step's wall time counts from its start to its end, while it shares the two
processors with the others, and its processors are its processor seconds over
its wall seconds. ``top`` spent most of its time in the seven Verilator
builds of the engine, each of which compiled with one job because the other
slot was busy: the sixteen-core model took 1,614 s, the eight-core 1,184 s,
the four-core 582 s, and the one- and two-core models 306 to 342 s each.

The running threads of the run's process tree were sampled every 10 s (581
samples). 469 samples found at most two at work, 91 found three and 21 found
four to nine. The excess was momentary: the Python driver of sby or of the
top-level runner beside two workers, the second thread of a simulator batch
row (a row's processor time matches its wall time), yosys preparing a proof
model, which parses on up to seven threads, once slang on eight threads
despite ``--threads 1``, and the simulator processes of ``make mutants`` (up
to six threads).

The last two runs on the CI machine (eight processors) failed. The first
failed ``top`` with six unexpected failures that its output did not name;
no run here has reproduced them. ``dv/run_top.py`` now ends its log with
every unexpected failure and the last lines of its run, and ``.ci/run``
prints the machine's processors and memory first and the failing lines of
every failed step last. The second failed eight proofs: the masked lane's
sum tasks had stopped elaborating when the Mask package began to take its
burst length from the DMA package, which their script did not read. A run
here on four processors showed the same eight, and after the script was
mended all eight pass.

That run also showed two faults of the proof runner. When sby leased its
second slot from the job server, a proof that held one slot waited for
another, and on few processors the proofs behind it waited too, until the
top-level runs gave a slot back. The runner now gives a proof its second
slot only where one is free at its start, and sby never sees the server.
And a wait for a slot that timed out just as a slot arrived dropped that
slot, which is the likeliest reason why make reported slots not given back
at the end of the earlier runs on six and eight processors. The runner now
keeps such a slot.

The tree of the previous release was run twice from a clean clone with an
empty HOME, side by side on the eight-processor machine on disjoint
processors: one on
six processors (``taskset -c 0-5``, where ``nproc`` gives six) and one
confined to two (``taskset -c 6,7``). Nothing else ran beside them.

On six processors every step passed in 1,703 s (28 minutes 23 seconds),
9,525 processor seconds in the steps. Make reported no slot left out.
Coverage over the three blocks was 99.0% of lines (4,290 of 4,333), 98.6%
of branches (2,001 of 2,029), 73 of 73 cover points and 13 of 13 other cover
properties. ``make formal`` passed its 86 tasks, the longest ``width8``
(130 s), ``noc`` ``order`` (118 s) and ``asks`` (115 s), and all 90 Mask
top-level runs passed.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall (s)
     - Processor (s)
     - Processors
   * - ``top``
     - pass
     - 1,659
     - 3,706
     - 2.2
   * - ``formal``
     - pass
     - 1,640
     - 2,757
     - 1.7
   * - ``unit``
     - pass
     - 878
     - 1,032
     - 1.2
   * - ``rns-top``
     - pass
     - 524
     - 541
     - 1.0
   * - ``top-random``
     - pass
     - 52
     - 51
     - 1.0
   * - ``rns-top-random``
     - pass
     - 6
     - 5
     - 0.8
   * - ``ct-compare``
     - pass
     - 11
     - 10
     - 0.9
   * - ``rns-ct-compare``
     - pass
     - 3
     - 2
     - 0.7
   * - ``model-test``
     - pass
     - 21
     - 19
     - 0.9
   * - ``perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``rns-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-model``
     - pass
     - 9
     - 9
     - 1.0
   * - ``msk-top``
     - pass
     - 716
     - 782
     - 1.1
   * - ``msk-top-random``
     - pass
     - 26
     - 24
     - 0.9
   * - ``msk-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-ct-compare``
     - pass
     - 11
     - 11
     - 1.0
   * - ``mutants``
     - pass
     - 243
     - 225
     - 0.9
   * - ``elab``
     - pass
     - 4
     - 4
     - 1.0
   * - ``coverage``
     - pass
     - 3
     - 3
     - 1.0
   * - ``lint-8-4``
     - pass
     - 63
     - 59
     - 0.9
   * - ``lint-1-2``
     - pass
     - 13
     - 11
     - 0.8
   * - ``lint-2-2``
     - pass
     - 23
     - 17
     - 0.7
   * - ``lint-4-8``
     - pass
     - 62
     - 53
     - 0.9
   * - ``lint-16-4``
     - pass
     - 149
     - 129
     - 0.9
   * - ``lint-rns``
     - pass
     - 37
     - 32
     - 0.9
   * - ``lint-msk``
     - pass
     - 49
     - 43
     - 0.9

Confined to two processors every step passed in 4,928 s (82 minutes 8
seconds), 9,526 processor seconds in the steps, within the 100 minutes set
for two processors. ``top`` and ``formal`` held the two slots for the first
47 minutes, and the other steps followed as they ended. Make reported no
slot left out, and coverage and the proofs came out as on six processors.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall (s)
     - Processor (s)
     - Processors
   * - ``top``
     - pass
     - 3,765
     - 3,811
     - 1.0
   * - ``formal``
     - pass
     - 2,837
     - 2,750
     - 1.0
   * - ``unit``
     - pass
     - 1,025
     - 1,005
     - 1.0
   * - ``rns-top``
     - pass
     - 388
     - 494
     - 1.3
   * - ``top-random``
     - pass
     - 47
     - 44
     - 0.9
   * - ``rns-top-random``
     - pass
     - 3
     - 2
     - 0.7
   * - ``ct-compare``
     - pass
     - 10
     - 10
     - 1.0
   * - ``rns-ct-compare``
     - pass
     - 3
     - 2
     - 0.7
   * - ``model-test``
     - pass
     - 21
     - 20
     - 1.0
   * - ``perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``rns-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-model``
     - pass
     - 7
     - 7
     - 1.0
   * - ``msk-top``
     - pass
     - 655
     - 773
     - 1.2
   * - ``msk-top-random``
     - pass
     - 28
     - 25
     - 0.9
   * - ``msk-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-ct-compare``
     - pass
     - 13
     - 12
     - 0.9
   * - ``mutants``
     - pass
     - 279
     - 274
     - 1.0
   * - ``elab``
     - pass
     - 5
     - 4
     - 0.8
   * - ``coverage``
     - pass
     - 3
     - 3
     - 1.0
   * - ``lint-8-4``
     - pass
     - 53
     - 53
     - 1.0
   * - ``lint-1-2``
     - pass
     - 11
     - 11
     - 1.0
   * - ``lint-2-2``
     - pass
     - 15
     - 15
     - 1.0
   * - ``lint-4-8``
     - pass
     - 48
     - 47
     - 1.0
   * - ``lint-16-4``
     - pass
     - 109
     - 108
     - 1.0
   * - ``lint-rns``
     - pass
     - 24
     - 23
     - 1.0
   * - ``lint-msk``
     - pass
     - 33
     - 33
     - 1.0

The tree as it lands now was run once from a clean clone with an empty
HOME on six processors (``taskset -c 0-5``), and nothing else ran beside
it. Every step passed in 1,352 s (22 minutes 32
seconds), 7,654 processor seconds in the steps. Coverage over the three
blocks was 99.0% of lines (4,406 of 4,449), 98.7% of branches (2,053 of
2,081), 73 of 73 cover points and 13 of 13 other cover properties.
``make formal`` passed its 86 tasks, ``make mutants`` ran its 90 rows with
no survivor that is not waived, proved equivalent or a known failure (M81),
and all 100 Mask top-level runs passed. The run confined to two processors was not repeated
for this tree.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall (s)
     - Processor (s)
     - Processors
   * - ``top``
     - pass
     - 1,318
     - 3,832
     - 2.9
   * - ``formal``
     - pass
     - 1,265
     - 1,855
     - 1.5
   * - ``unit``
     - pass
     - 532
     - 627
     - 1.2
   * - ``rns-top``
     - pass
     - 288
     - 349
     - 1.2
   * - ``top-random``
     - pass
     - 67
     - 67
     - 1.0
   * - ``rns-top-random``
     - pass
     - 3
     - 3
     - 1.0
   * - ``ct-compare``
     - pass
     - 10
     - 9
     - 0.9
   * - ``rns-ct-compare``
     - pass
     - 1
     - 1
     - 1.0
   * - ``model-test``
     - pass
     - 17
     - 15
     - 0.9
   * - ``perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``rns-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-model``
     - pass
     - 7
     - 7
     - 1.0
   * - ``msk-top``
     - pass
     - 535
     - 457
     - 0.9
   * - ``msk-top-random``
     - pass
     - 11
     - 8
     - 0.7
   * - ``msk-perf``
     - pass
     - 0
     - 0
     - 0.0
   * - ``msk-ct-compare``
     - pass
     - 5
     - 4
     - 0.8
   * - ``mutants``
     - pass
     - 214
     - 215
     - 1.0
   * - ``elab``
     - pass
     - 2
     - 2
     - 1.0
   * - ``coverage``
     - pass
     - 2
     - 2
     - 1.0
   * - ``lint-8-4``
     - pass
     - 33
     - 33
     - 1.0
   * - ``lint-1-2``
     - pass
     - 6
     - 6
     - 1.0
   * - ``lint-2-2``
     - pass
     - 9
     - 9
     - 1.0
   * - ``lint-4-8``
     - pass
     - 32
     - 30
     - 0.9
   * - ``lint-16-4``
     - pass
     - 82
     - 77
     - 0.9
   * - ``lint-rns``
     - pass
     - 21
     - 19
     - 0.9
   * - ``lint-msk``
     - pass
     - 30
     - 27
     - 0.9

The tree of commit 23f1d29, which holds the RTL of this release (that of
7c01841), was run twice from a clean clone with an empty HOME, nothing else
running beside it: once on all eight processors, where every step passed in
1,110 s (18 minutes 30 seconds) with 8,299 processor seconds in the steps, and
once confined to two (``taskset -c 0,1``), where every step passed in 4,568 s
(76 minutes 8 seconds) with 8,789 processor seconds. ``top`` held most of
the two-processor run's length. Coverage over the three blocks was 99.1% of
lines (4,525 of 4,565), 98.9% of branches (2,110 of 2,134), 73 of 73 cover
points and 13 of 13 other cover properties. ``make formal`` passed its 86
tasks, all 132 Mask top-level runs passed, and ``make mutants`` found no
planted fault of its 90 that was neither killed nor waived. An earlier
run of 7c01841 on eight processors had taken 2,544 s and 17,119 processor
seconds, ``top`` alone 8,407; what else the machine ran then is not on
record, and the difference was not looked into further.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall, 8 processors (s)
     - Processor, 8 processors (s)
     - Wall, 2 processors (s)
     - Processor, 2 processors (s)
   * - ``top``
     - pass
     - 1,068
     - 3,904
     - 3,900
     - 4,101
   * - ``formal``
     - pass
     - 969
     - 1,967
     - 2,353
     - 2,257
   * - ``unit``
     - pass
     - 597
     - 753
     - 830
     - 776
   * - ``rns-top``
     - pass
     - 382
     - 378
     - 413
     - 384
   * - ``top-random``
     - pass
     - 53
     - 53
     - 52
     - 53
   * - ``rns-top-random``
     - pass
     - 3
     - 2
     - 3
     - 3
   * - ``ct-compare``
     - pass
     - 11
     - 10
     - 10
     - 10
   * - ``rns-ct-compare``
     - pass
     - 1
     - 1
     - 1
     - 1
   * - ``model-test``
     - pass
     - 17
     - 16
     - 20
     - 19
   * - ``perf``
     - pass
     - 0
     - 0
     - 0
     - 0
   * - ``rns-perf``
     - pass
     - 0
     - 0
     - 0
     - 0
   * - ``msk-model``
     - pass
     - 13
     - 12
     - 12
     - 12
   * - ``msk-top``
     - pass
     - 660
     - 674
     - 559
     - 665
   * - ``msk-top-random``
     - pass
     - 15
     - 13
     - 14
     - 11
   * - ``msk-perf``
     - pass
     - 0
     - 0
     - 0
     - 0
   * - ``msk-ct-compare``
     - pass
     - 6
     - 6
     - 6
     - 5
   * - ``mutants``
     - pass
     - 277
     - 257
     - 270
     - 268
   * - ``elab``
     - pass
     - 3
     - 3
     - 2
     - 2
   * - ``coverage``
     - pass
     - 4
     - 4
     - 3
     - 3
   * - ``lint-8-4``
     - pass
     - 39
     - 38
     - 34
     - 34
   * - ``lint-1-2``
     - pass
     - 8
     - 8
     - 7
     - 7
   * - ``lint-2-2``
     - pass
     - 12
     - 10
     - 9
     - 9
   * - ``lint-4-8``
     - pass
     - 42
     - 37
     - 33
     - 32
   * - ``lint-16-4``
     - pass
     - 103
     - 95
     - 86
     - 85
   * - ``lint-rns``
     - pass
     - 23
     - 21
     - 23
     - 22
   * - ``lint-msk``
     - pass
     - 43
     - 37
     - 31
     - 30

Top-level tests
---------------

Each test is a file in ``dv/tests/cases`` with a fixed seed and the build it
needs (cores and lanes).

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it covers
   * - ``job_n64``, ``job_n256``, ``job_n1024``, ``job_n4096``
     - 1 core, 2 lanes
     - every transfer, transform and pointwise instruction at each N, random
       q, buffers across 4 KiB and above 4 GiB
   * - ``lanes4_mixed``, ``lanes8_mixed``
     - 1 core, 4 and 8 lanes
     - the same programs at every N on 4 and 8 lanes
   * - ``q_max``
     - 1 core, 2 lanes
     - the largest NTT-friendly q below 2^31, inputs 0 and q - 1
   * - ``incomplete_basemul``, ``lanes4_basemul``, ``lanes8_basemul``,
       ``lanes2_basemul_n4096``
     - 1 core, 2 to 8 lanes
     - incomplete transforms and BASEMUL, Kyber's parameters among them
   * - ``interleave_pairs_l2/l4/l8``
     - 1 core
     - two instructions back to back, independent or sharing a slot, buffer
       or key lines (two compute streams, scoreboard rules)
   * - ``interleave_random_l2/l4/l8``
     - 1 core
     - random legal programs over every instruction
   * - ``alt_moduli``, ``layers_alternate``, ``seed_reuse``, ``seed_change``
     - 1 core, 2 lanes
     - moduli, layer counts and seeds changing between jobs on one core
   * - ``buffer_order``
     - 1 core, 2 lanes
     - a load after a store to the same buffer sees the stored data
   * - ``key_faults``, ``key_misaligned``, ``release``
     - 1 core, 2 lanes
     - tags, faults, alignment, context release
   * - ``desc_error``, ``illegal``, ``ignored_fields``, ``bus_error``
     - 1 core, 2 lanes
     - descriptor checks, every ILLEGAL rule, bus errors on every transfer
   * - ``ring_config``, ``ring_wrap``, ``ring_bus_error``, ``irq``
     - 1 core, 2 lanes
     - registers, refused writes, completion flow control, phase bits,
       ring errors, interrupt
   * - ``multicore_c2``, ``multicore_c4``, ``multicore_c8``,
       ``multicore_c16``
     - 2 to 16 cores
     - keys loaded per ring, then many jobs across eight rings
   * - ``multicore_c8_held_port``
     - 8 cores, 4 lanes
     - a job at N = 4,096 on every core while the host port is held and
       released under three traffic profiles, with the testbench's port
       controls written on the edges where host memory answers
   * - ``reset_traffic``
     - 2 cores, 2 lanes
     - reset with jobs running and reads outstanding, then fresh jobs
   * - ``ct_a``, ``ct_b``
     - 1 core, 2 lanes
     - the same public job with different secret data (constant time)
   * - design-review and second-review cases
     - see the design review
     - ``dr1_stale_slot``, ``dr2_keyload32``, ``dr2_two_contexts``,
       ``dr4_basemul_n64_l4``, ``dr4_basemul_n64_l8``, ``dr6_full_queue``,
       ``dr7_abort``, ``dr9_new_modulus``, ``sr1_config_held``,
       ``sr6_small_then_large``
   * - ``tb_smoke``
     - 1 core, 2 lanes
     - the testbench's own bring-up case, with an access in the first cycle
       after reset
   * - ``dma_abort_inflight``, ``dma_abort_gather``
     - 2 cores, 2 lanes
     - abort of a ring whose job has sixteen bursts outstanding, with write
       responses held and returned out of order and read beats interleaved
       across every ID, beside other rings' jobs on the same cores
   * - ``dma_bus_error_store``, ``dma_bus_error_keyload``,
       ``dma_bus_error_codes``
     - 1 core, 2 lanes
     - SLVERR and DECERR on HSTORE, KEYSTORE and KEYLOAD, and the response
       codes other tests leave out on HLOAD, seed, program, descriptor and
       completion transfers
   * - ``bus_error_store_illegal``, ``bus_error_fetch_illegal``
     - 1 core, 2 lanes
     - a bus error on a store, a load or the seeds outranks an illegal
       instruction refused before its response
   * - ``quiet_after_error_hstore``, ``_kstore``, ``_keystore``,
       ``_keyload``
     - 1 core, 2 lanes
     - no instruction waiting behind a KLOAD issues after an HLOAD's error
       response, checked on the manager port and through the free lines
   * - ``operands_above_q``, ``operands_above_q_c2``
     - 1 and 2 cores, 2 lanes
     - operands at or above q through every arithmetic instruction, stores
       with any data, then exact jobs on the same cores
   * - ``rst_mid_burst``
     - 2 cores, 2 lanes
     - reset with sixteen bursts outstanding, a register write and read in
       the first cycle after reset, a descriptor read during the reset sweep
   * - ``dma_config_busy``
     - 1 core, 2 lanes
     - every ring configuration register refused while the ring runs or
       aborts
   * - ``fault_line_order``, ``iso_first_fault_kload``,
       ``iso_first_fault_order``, ``iso_first_fault_write``,
       ``iso_fault_saturation``
     - 1 and 2 cores, 2 lanes
     - the first faulting line when faults return out of line or program
       order, dropped writes, the saturating fault count
   * - ``iso_release_race``, ``iso_write_race``
     - 2 cores, 2 lanes
     - release sweeps and takeovers of free lines racing other contexts'
       reads (*Isolation and races*)
   * - ``mc_*``
     - 2 cores, 2 lanes
     - one test for each Murphi counterexample (*Isolation and races*)
   * - ``dr8_back_to_back``, ``dr10_load_during_ntt``
     - 1 core and the default build
     - the seed wait of promoted jobs and the load rates during a transform,
       with their figures in ``build/top/results.txt``
   * - ``busy_short_c8_n64``, ``busy_short_c8_n256``,
       ``busy_short_c16_n64``, ``busy_short_c16_n256``
     - 8 and 16 cores, 4 lanes
     - one KEYLOAD job per ring, then 64 jobs across eight rings on the
       resident keys at N = 64 and 256, host memory in profile 3, for the
       cores-busy figures of short jobs (below)
   * - ``ctl_abort``, ``ctl_disable``, ``ctl_release``,
       ``ctl_full_queue``, ``ctl_bus_error``, ``ctl_reset``,
       ``ctl_completion_order``
     - 8 cores, 4 lanes (the last one core, 2 lanes)
     - abort, disable, release, full completion queues, ring errors and
       reset while other rings' control commands are outstanding
       (*Control commands outstanding*)
   * - ``ring_consume_early``, ``fault_meet``, ``ctl_choice_meets_drop``
     - 1 core, 2 lanes
     - a host that consumes completions before their write responses, a key
       fault and a DMA fault in one cycle, a descriptor read choice in the
       cycle of a drop (*Cases met on purpose*)

Cores busy with short jobs
--------------------------

The cores-busy target is stated for the default build with 64 jobs queued
and keys resident, and ``multicore_c8`` measures it at N = 1,024. The
``busy_short_*`` tests run the same pattern with short jobs, where the
dispatcher's control port rather than the cores sets the pace. Their figures
are reported beside the target and are not held to it. The target's own row
leaves them out, and the control-command tests below as well, because their
host memory is slow on purpose. ``dv/perf_report.py`` takes the monitor's
window that holds the 64 jobs. A run whose 64 jobs fall into several windows, because
every core went idle in between, has no sample and fails its row.

.. list-table:: Cores busy, 64 jobs on resident keys, host memory profile 3
   :header-rows: 1

   * - Build
     - N = 64
     - N = 256
   * - 8 cores, 4 lanes
     - 94.2%
     - 96.7%
   * - 16 cores, 4 lanes
     - 85.7%
     - 87.5%

These are the figures of the pipelined control port (``make test``). With one
control command in flight the same tests gave 54.5% and 93.6% at eight cores
and 59.0% and 83.3% at sixteen. Then no job was promoted from the pending
slot at N = 64, so the cores waited for descriptors rather than the other way
round. The N = 64 figure also moved with the testbench seed, from 54.5% to
93.1% at eight cores over the test's own seed and three others, because it
follows how long each job stays current more than how many jobs the block
completes.

Control commands outstanding
----------------------------

These tests run eight rings, on eight cores but for the last, with a host
memory that answers slowly (profile 2) or in gathered rounds (profile 4), so
that a dispatcher that keeps several descriptor reads and completion writes
in flight would have them outstanding when the event under test arrives.
Every ring other than the one under test streams short HLOAD, NTT and HSTORE
jobs that are checked in full. The outcomes come from the model and from the interface
specification's sections *Rings and completions*, *Errors*, *Abort*, *Key
memory* and *Reset*.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
     - What must hold
   * - ``ctl_abort``
     - a ring of long jobs aborted beside seven streaming rings in thirteen
       rounds: with one or two jobs fetched, with two more queued 0 to 2,500
       cycles before the abort, and with only queued jobs, aborted 0 to
       2,000 cycles after the doorbell
     - every fetched job ends ``ABORTED``, the ring ends disabled and idle,
       the other rings' jobs are unaffected and the ring runs again. Where
       the ring can hold only one job, the testbench's abort checks are
       armed as well
   * - ``ctl_disable``
     - ``ENABLE`` cleared 0 to 2,500 cycles after a doorbell, with earlier
       jobs of the ring fetched or not, in seven rounds
     - fetched jobs run to their end with their completions, the ring ends
       disabled and idle, takes a new configuration and restarts from
       cleared pointers
   * - ``ctl_release``
     - one context on two rings with twelve jobs each on its resident keys,
       release attempts while they are queued and completing, the release
       of an unbound context meanwhile
     - every release of the bound context is refused with
       ``RELEASE_REFUSED`` and nothing changed, the unbound one is swept
       beside the running jobs, both contexts read zeros with a fault after
       their releases
   * - ``ctl_full_queue``
     - a two-entry ring whose host consumes late, a four-entry ring with four
       long jobs in flight and five streaming rings, then a completion
       write held without a response
     - ``SQ_HEAD`` never passes the reservation, exactly one descriptor per
       consumed entry is fetched, phase bits follow the wrap, ``CQ_TAIL``,
       ``IDLE`` and the interrupt bit wait for the held response
   * - ``ctl_bus_error``
     - DECERR on the fourth descriptor of a ring with long jobs before it,
       SLVERR on the first descriptor of another, SLVERR on the second
       completion of a two-entry ring, four streaming rings, in profiles 2
       and 4
     - ``SQ_HEAD`` stays at the failing descriptor and nothing behind it
       runs, ``CQ_TAIL`` passes the failed record, ``ERROR`` and the
       interrupt error bits are set and raise ``irq``, the other rings and
       the fetched jobs complete, the rings run again on fresh queues
   * - ``ctl_reset``
     - reset while all eight rings stream, once with the port frozen at
       three or more bursts, once in gathered rounds and once in profile 3
     - a register write and read in the first cycle after reset, rings set
       up and rung during the reset sweep, registers at their reset values,
       fresh jobs correct
   * - ``ctl_completion_order``
     - eight rings on one core, every job with its own tag and program
       length, one ring of two entries consumed one at a time so that its
       completions wrap twice, in profiles 2 and 4
     - each ring's records land in the order its jobs were fetched, which
       on one core is the order they end, with the phase bit of each lap
   * - ``ctl_read_error_burst``
     - a descriptor read answered with an error while later reads of the
       same ring are in flight, on two cores
     - the failing descriptor and every later one of the ring are dropped,
       ``SQ_HEAD`` stops before the failing entry, the ring reads ``ERROR``
       and raises the error interrupt, and the other ring keeps fetching
   * - ``ctl_choice_meets_drop``
     - a ring of sixteen invalid descriptors whose read of entry 0 to 5
       fails, in 24 rounds on fresh queues, host memory in profiles 0 and 1
     - ``SQ_HEAD`` and ``CQ_TAIL`` stop at the failing entry, every
       descriptor before it completes ``DESC_ERROR``, the ring reads
       ``ERROR``, and the ring engine chooses the ring's next read in the
       cycle the failed read is dropped (the dispatcher checker's cover
       property ``cover_ctl_choice_meets_drop``)

Where the specification leaves the outcome to timing, the test accepts every
allowed one. A job submitted with ``maybe`` in the model may or may not be
fetched before its ring stops (and, before a reset, may or may not end), so
its host writes and its completion are optional writes. Its ring's
``SQ_HEAD`` and ``CQ_TAIL`` are then not compared, and the test waits for
the ring to read disabled and idle. The jobs of one ring share their tag and
outcome, so a record is correct in whichever entry it lands.

The testbench's abort checks are kept per ring. They would flag the
completion of one aborted job while another job of the same ring still
drains, which the specification allows, so rounds that can leave more than
one job on the aborted ring rely on the write checker alone.

Two points of the specification are open. The first is whether a
descriptor read in flight when ``ENABLE`` is cleared is dropped or completes
the fetch (for an abort it is dropped), and ``ctl_disable`` accepts either.
The second is whether ``CQ_TAIL`` may count a later entry whose write
response returns before an earlier entry's. ``ring_consume_early`` holds a
completion's response while a later completion of the same ring is
written, but it lets the responses go oldest first, so no test depends on
it.

Three rules needed a reading. A completion counts as written once its
write response has arrived, as ``CQ_TAIL`` counts it, so ``IDLE`` stays low
while a completion write of the ring waits for its response, and
``CQ_TAIL`` has caught up with ``SQ_HEAD`` when ``IDLE`` is seen. After a
descriptor read error ``SQ_HEAD`` stays at the failing descriptor, so the
descriptors behind it are taken as never fetched, even where their reads
returned first. The release refusal for a
fetched job of the context that has not completed cannot be reached from the
ports, because ``CONTEXT`` cannot change until the ring is idle, and the
refusal for a bound context covers it.

Tests that already covered parts of this with one or two rings are kept as
they are: ``dr7_abort``, ``abort_enable_clear`` and ``dma_abort_inflight``
(abort), ``sr1_config_held`` and ``release`` (refused releases),
``dr6_full_queue`` and ``ring_wrap`` (reservation), ``ring_bus_error`` and
``dma_bus_error_codes`` (ring errors), ``reset_traffic``, ``rst_mid_burst``
and ``tb_smoke`` (reset and the first cycle after it). None disabled a ring
while its descriptors were being fetched.

Cases met on purpose
--------------------

Three cases happen rarely under random traffic, so each has a test that
builds it.

The host of ``ring_consume_early`` consumes a completion entry as soon as
its phase bit turns new. The testbench parks the write response of every
completion record of the ring until the script lets it go, and the script
polls the entry in host memory, writes ``CQ_HEAD`` past it, reads
``CQ_TAIL`` and the ring's interrupt bit unchanged, and only then lets the
response go. It then waits for the interrupt and for ``CQ_TAIL`` to pass
the entry. The ring has two entries and twelve jobs. With both records
written and parked and four descriptors queued, consuming entry 0 lets
exactly one more descriptor through (``SQ_HEAD`` ends at 3, not 4). We saw
that a descriptor read issued behind a parked completion write counts in
``SQ_HEAD`` only once that write's response has arrived, because its data
passes into the block behind older control responses, as the specification
says. The test therefore reads ``SQ_HEAD`` after the responses and never
waits for a fetch while a response is parked.

``fault_meet`` makes a KLOAD's key fault and a DMA notice of the same job
reach the sequencer in one cycle. Each round runs an HLOAD that the host
answers after a fixed 40 cycles, then a DMA instruction, then a KLOAD of
another context's lines into the HLOAD's slot, which therefore waits for
it. The host delays the DMA instruction's response by one more cycle in
each round, so its notice crosses the key fault's cycle. The testbench
counts the cycles in which a key fault and a DMA fault or bus error of one
job arrive together at a sequencer (the only place it looks inside the
block) and each sweep must show one. In the first sweep the DMA
instruction is an HSTORE that meets SLVERR, so the completion is
``BUS_ERROR`` at the HSTORE with the KLOAD's faults, which issued long
before the write response came back. In the second it is a KEYSTORE of
other-context lines above the KLOAD's, and the first faulting line is the
KEYSTORE's, because it is the earlier instruction. An HLOAD that meets
SLVERR did not meet a KLOAD's fault in the same kind of sweep: both land in
the scratchpad through the mover, which serves them in turns, and their
notices came an odd number of cycles apart. A key instruction ahead of the
DMA instruction cannot meet it at one core, because issue is in order and
the DMA's notice comes later than the key port's.

The ring engine chooses a descriptor read only for a ring that is enabled,
not aborting and not in error, and it drops a read that failed or whose
ring is aborting or in error. A choice can still meet a drop of the same
ring when the read failed, because ``ERROR`` rises in the cycle after the
drop. ``ctl_choice_meets_drop`` hit this in 7 of its 24 rounds, and the
pointers, the completions and ``ERROR`` came out as the model gives them.

Isolation and races
-------------------

These tests aim at the places where two accesses meet on one key line: a
release sweep against reads and writes, a write that takes over a free line
against another context's read, a foreign write against the owner's read,
and the first faulting line when faults come back out of program order. The
outcomes come from the interface specification's tag rules and its section
*Where accesses meet*. Where the specification leaves the order free, a test
is built so that every allowed order gives the same host writes, and the
docstring of each case says how.

Key bank unit test
~~~~~~~~~~~~~~~~~~

``dv/unit/keybank`` drives one ``apy_keymem_bank`` (bank 5, with
``apy_ram_1rw`` as it is and the bank's bound checker) through its ports. The
testbench plays the request plane with the bank's credits, and the response
plane as a four-flit FIFO whose pops can be stalled, so a response flit sent
without a credit fails the test. Its reference keeps, for every line, the set
of states the line may be in. Requests take effect in the order they enter
the bank. A request that may have met a release sweep may see the line before
or after the sweep's step on it, each response removes the states it rules
out, and a line with no state left is an error. A write is checked through
its acknowledgement's fault bit and through every later read of the line.

The sweep's step on a line cannot be seen at the ports, so the test finds it.
For a row r it releases context 1 and reads row r as context 1 (with a read
of another context beside it) a given number of cycles after the release
command. The outcome changes once as that offset grows, from the old line to
zeros with a fault, so a bisection over 0 to 528 cycles finds the first offset
that gives zeros. Every offset from four cycles before it to four after it is
then run once and counted, and an old line after a cleared one fails.

.. list-table::
   :header-rows: 1

   * - Part
     - What it drives
     - What must hold
   * - read races
     - rows 0, 1, 2, 100, 254 and 255, with only the row, its two neighbours
       or every row owned by the released context
     - old line before the step, zeros with a fault from the step on, the
       foreign read always zeros with a fault, every released row free after
       the sweep
   * - free line retagged
     - context 2 writes a free row, context 1 reads it three cycles before to
       three cycles after
     - the write stores, the read gets zeros with a fault, context 2 reads its
       line back
   * - foreign write
     - context 2 writes a row of context 1 around context 1's read
     - the write is dropped with a fault, the owner reads its own line
   * - retag during the release
     - context 2 writes a row of context 1, one cycle before, with or after
       context 1's read, at every offset within eight cycles of the sweep step
     - a dropped write leaves a line that the sweep clears, a stored one a
       line of context 2 that context 1 never reads back
   * - sweep under traffic
     - reads of two other contexts as fast as credits allow while every row,
       or every other row, is swept
     - the sweep ends within 516 cycles of the command, no read waits more
       than one cycle longer than without the sweep
   * - stalled responses
     - reads and writes back to back with the response plane stalled, then
       popped at random
     - no response flit without a credit, read data flits back to back,
       every response correct
   * - random traffic
     - 12,000 requests of three initiators and three contexts on six rows
       with releases, then 6,000 more in which requests of the released
       context also meet its sweep
     - every response matches a state its line may have been in
   * - reset
     - reset with requests in flight, requests in the first cycle after it
       and during the reset sweep
     - nothing answered during the 256-cycle reset sweep, then zeros with a
       fault and writes that store
   * - latency
     - one read at a time into an idle bank, hits and faults
     - the same latency for both

The release context stays on ``key_bank_release_ctx`` for the whole sweep, as
the ``RELEASE`` register holds it, because the bank compares tags with it
while it walks.

Race tests at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it covers
   * - ``iso_release_race``
     - 2 cores, 2 lanes
     - a released context owns four lines in every bank while jobs of two
       other contexts KLOAD and KEYSTORE those lines, ranges that reach into
       their own lines, and their own lines. The release comes 0 to 900
       cycles after their doorbells in seven rounds, three of which add a
       refused release during the sweep. The context is then bound again and
       reads zeros. Every read of a released line faults before and after the
       step, so the host writes do not depend on the offset
   * - ``iso_write_race``
     - 2 cores, 2 lanes
     - one context takes free lines with KEYLOAD and KSTORE while another
       reads them with KLOAD and KEYSTORE, the reader's doorbell 300 cycles
       before to 600 cycles after the writer's; the reader faults in either
       order and the writer reads its lines back

Murphi counterexamples
~~~~~~~~~~~~~~~~~~~~~~

Each run of ``dv/murphi/run.sh`` with one rule cleared stops on a
counterexample, described in *Protocol models*. Each becomes a top-level test
that drives the same pattern through the block, checked against the model and
by the bound checkers of the network and the key banks.

.. list-table::
   :header-rows: 1

   * - Run (rule cleared)
     - Counterexample
     - Test
     - What the test drives
   * - ``noc_no_lock`` (output lock)
     - a read reaches the target between the two flits of another
       initiator's write
     - ``mc_output_lock``
     - two cores KSTORE and KEYLOAD lines of the same banks at once and read
       them back whole
   * - ``noc_no_both_flits`` (packet starts with both flits queued)
     - an output locks to a write whose second flit has not arrived
     - ``mc_both_flits_queued``
     - KEYLOAD of both cores' jobs under interleaved host read data, with
       KSTORE of both cores into the same banks
   * - ``noc_no_response_room`` (target response room)
     - a target takes a write while its read data holds both response
       credits
     - ``mc_response_room``
     - KLOADs into a core busy with two transforms while the other core's
       KSTOREs to the same banks need acknowledgements
   * - ``noc_no_reserve`` (initiator reservation)
     - reads to two targets owe more flits than the initiator's FIFO holds
     - ``mc_reserve_room``
     - KLOADs of both cores beside interleaved transforms, and a KEYSTORE
       through the DMA
   * - ``keybank_no_in_flight`` (count responses in flight)
     - two reads and a write in consecutive cycles overflow the response FIFO
     - ``mc_count_in_flight``
     - alternating KLOAD, KSTORE and KEYSTORE of both cores on the same lines
       beside a transform
   * - ``keybank_no_quiet_release`` (release only when quiet)
     - a write of the released context lands behind the sweep
     - ``mc_quiet_release``
     - release right after a job whose last instruction is a KEYLOAD or
       KSTORE, the context bound again at once, and its lines read as zeros
   * - ``keybank_no_sweep_turn`` (sweep every other cycle)
     - reads of other contexts keep the port two cycles in a row
     - ``mc_sweep_turn``
     - a sweep of 2,048 lines while two cores KLOAD the same banks without a
       break, ``RELEASE_BUSY`` polled with a budget of 700 cycles
   * - ``keybank_no_drop`` (drop a foreign write)
     - a write of context 2 replaces a line of context 1
     - ``mc_drop_foreign_write``
     - KSTORE and KEYLOAD of one context over another's lines while the owner
       reads them, at three offsets, counted as faults

First faulting line
~~~~~~~~~~~~~~~~~~~

The completion names the lowest faulting line of the earliest faulting
instruction, which is not always the first fault to reach the core or the
DMA. In these tests another context owns four-line holes in the owner's
lines.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it covers
   * - ``iso_first_fault_kload``
     - 2 cores, 2 lanes
     - KLOAD and KEYSTORE ranges with two or three holes, beside a transform
       and under the other core's key traffic
   * - ``iso_first_fault_order``
     - 1 core, 2 lanes
     - two faulting key instructions, the first with only a high hole and the
       second with only a low one, in seven pairs of KLOAD, KEYSTORE,
       KEYLOAD and KSTORE, with late write responses
   * - ``iso_first_fault_write``
     - 2 cores, 2 lanes
     - KEYLOAD and KSTORE at N = 4,096 dropped on holes on both sides of
       burst boundaries, the lowest hole late in the range
   * - ``iso_fault_saturation``
     - 1 core, 2 lanes
     - 256 KLOADs of 256 free lines, 65,536 faults, reported as 65,535

Results
~~~~~~~

Every test above passes in the simulator and in Verilator. The key bank unit
test runs 35,996 requests in about 192,000 cycles. It finds the sweep's step
on row r at r + 2 cycles after the release command at the bank's ports, with
or without other rows of the released context, and hits each of the four
cycles before and after the step on every row it tries. In the retag race
each order of write and read showed all three outcomes it allows, for example
a read one cycle ahead of the write seeing the old line while the write, after
the step, stored. Reads into an idle bank take 3 cycles at the bank's ports, hits and
faults alike, and a sweep of all 256 rows under traffic took 513 cycles from
the command to ``bank_key_release_busy`` low.

The first-fault tests only mean something if a lower line's fault does reach
the core or the DMA after a higher one's. A throw-away probe on the network's
response outputs (not in the repository) counted such inversions: 26 in
``iso_first_fault_kload`` (22 of them at the DMA), 9 at the DMA in
``iso_first_fault_order`` and 3 in ``iso_first_fault_write``.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
   * - ``iso_release_race``
     - 52,194
   * - ``iso_write_race``
     - 32,479
   * - ``iso_first_fault_kload``
     - 76,060
   * - ``iso_first_fault_order``
     - 22,252
   * - ``iso_first_fault_write``
     - 43,309
   * - ``iso_fault_saturation``
     - 167,362
   * - ``mc_output_lock``
     - 9,102
   * - ``mc_both_flits_queued``
     - 13,229
   * - ``mc_response_room``
     - 10,342
   * - ``mc_reserve_room``
     - 28,417
   * - ``mc_count_in_flight``
     - 2,656
   * - ``mc_quiet_release``
     - 16,925
   * - ``mc_sweep_turn``
     - 36,203
   * - ``mc_drop_foreign_write``
     - 10,051

``iso_fault_saturation`` is the long one, because 65,536 faults need all 256
instructions of a program to read 256 lines each.

Planted faults
--------------

``dv/mutants/draw.sh`` drew 30 RTL lines once with ``shuf`` across the units,
half of them on control lines, and gave each the first operator of a fixed
list that the line holds. ``dv/mutants/table.tsv`` keeps each row's old text,
new text and the test that should catch it. The table was committed before
any run. ``make mutants`` applies each row to a copy of the RTL, checks that
the copy builds and passes lint, and runs the row's test. These are
deliberate test bugs, applied only to copies.

The first run of the 30 drawn rows killed 20. Two rows did not build (an
index past the end of an array and a width that no longer fits) and left the
table, and two rows drawn later took their place. Of the survivors, two got
a test that catches them (``ring_bus_error`` and the new
``abort_enable_clear``), two were caught once counter assertions were added
for the mover's wait counts and the DMA's key acknowledgements, and one of
the later rows got the new test ``illegal_fields``. One row is proved
equivalent with the equivalence checker (``dv/mutants/equiv``), and two are
waived in ``dv/mutants/waived.txt`` with their reasons. Every other row is
killed by its test in ``make mutants``.

What is not checked yet
-----------------------

Coverage
--------

``make coverage`` reads the Verilator runs of ``make test`` (the unit tests
and every top-level test) and counts, over
``rtl/*.sv``, every source line inside a Verilator line or branch coverage
point and every arm of an if, ternary or case. The target is 90% of lines and
90% of branches. Exclusions, each with its reason, are in
``dv/coverage/exclude.txt``, and the test plan's cover points (SVA ``cover
property`` in ``dv/bind/apy_cover*.sv``) are listed in
``dv/coverage/cover_points.txt``. A cover point that no test hits
fails the target unless it is listed in ``dv/known_failures.txt`` and in the
known issues.

What is not checked yet
-----------------------

The test list above is what runs. Gaps that are known stand in the known
issues of the README, and tests that fail on the design are listed in
``dv/known_failures.txt``.

The RNS pipeline
----------------

The RNS pipeline (``apy_rns_top``) is checked in the same way, with its own
part of the reference model and its own tests in ``dv/tests/cases/rns``. The
top-level testbench is the engine's, built for the RNS top (see *Top-level
testbench, The RNS pipeline*), so the register driver, the host memory, the
write checker and the protocol checkers are the same code.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make rns-vectors``
     - the model writes one vector folder per RNS test
   * - ``make rns-top``
     - every RNS test in the simulator and in Verilator with assertions on,
       Verilator counting line and branch coverage, and both runs of a test
       compared on their last cycle and their manager-port trace
   * - ``make rns-top-random``
     - ``rns_smoke``, ``rns_bconv_smoke``, ``rns_ksip_smoke`` and
       ``rns_reset_mid_job`` again in the simulator from a random state of
       every flop of the block
   * - ``make rns-perf``
     - the figures below, from the simulator's logs of ``make rns-top``
   * - ``make rns-ct-compare``
     - ``rns_ct_a`` and ``rns_ct_b`` in the simulator, each writing its
       manager-port trace, and the two traces compared line by line
   * - ``make rns-test``
     - the four above, run by ``make test``

Every test checks every write beat and completion record against the model
(optional beats of stopped jobs at most once each), the register reads of its
script, the engine's AXI4 and AXI4-Lite protocol checks, the block's port
rules of ``tb_rns_port`` and the designers' bound checkers, and it fails when
its cycle budget from ``meta.txt`` runs out. The host memory answers with the
traffic profile the test or its seed picks, so read latency, RVALID and
BVALID gaps, AWREADY, WREADY and ARREADY all vary.

Among the port rules, every data AW must be the next write of a job in flight,
and it may be issued only once every read of its unit has had its last R beat.
``tb_rns_port`` rebuilds each job's units from the descriptor beats it sees and
counts the answers to each tile's reads since that descriptor was fetched. A
tile that other jobs also read is counted with their answers, so shared inputs
can only make the check looser. A test can ask the host memory, through
``host_options.txt``, to take a read burst's data at its first beat and to
show a write burst's data only at WLAST, so that an output written over its
own unit's input comes back wrong if the write outruns the read.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``rns_smoke``, ``rns_bconv_smoke``, ``rns_ksip_smoke``
     - one small job of each operation
   * - ``rns_macs8``, ``rns_macs32``, ``rns_lincomb_one_macs8``,
       ``rns_lincomb_one_macs32``
     - one job of each operation, and LINCOMB with one operand, on the
       MACS = 8 and 32 builds
   * - ``rns_bconv_s1``, ``rns_bconv_s32_t64``, ``rns_e64``, ``rns_n65536``,
       ``rns_lincomb_one_operand``
     - the limits of S, T, E and N, and one-operand LINCOMB
   * - ``rns_modulus_max``
     - moduli just below 2^31 with data words 0, p - 1 and 2^32 - 1
   * - ``rns_desc_error``, ``rns_table_error``, ``rns_ignored_fields``
     - every descriptor and table rule, reserved fields and wrapping
       addresses
   * - ``rns_bus_error``
     - SLVERR and DECERR on table, data, key and write traffic of each
       operation
   * - ``rns_abort_queued``, ``rns_reset_mid_job``
     - abort of queued and running jobs, reset with bursts in flight and a
       register access in the first cycle after it
   * - ``rns_fence``, ``rns_random_rings``, ``rns_registers``
     - FENCE, four rings at once, the register map
   * - ``rns_r1_three_tables`` to ``rns_r5_full_range_keys``
     - the design-review cases R1 to R5 (*Design review, RNS pipeline*);
       ``rns_r4_abort_bconv`` has a read-error round whose failing burst is
       one of the sixteen held when the port freezes
   * - ``rns_write_marker_held``, ``rns_marker_meets_answer``
     - a job's end marker reaching the DMA with sixteen write responses
       held, and two end markers of one write count, the first done in the
       cycle a later job's write is answered (below)
   * - ``rns_obuf_full``
     - the output buffer full behind sixteen writes held at a frozen port
   * - ``rns_write_error_last``, ``rns_read_error_last``
     - SLVERR, then DECERR, on the last write burst or the last read of a
       BCONV job (TILES = 1, S = 1 or 2, T = 2), with five jobs of its shape
       queued behind it and five rung after its completion, so that a later
       job takes its job index again
   * - ``rns_ksip_keys_wait``, ``rns_ksip_in_place``
     - KSIP with D = 2 and 4 behind a D = 16 job that holds the key FIFO,
       and out0 over the unit's own tile a_(D-1) for D = 2 to 4, that tile's
       reads answered 300 cycles after their AR, with data taken at the first
       read beat and shown at WLAST
   * - ``rns_ct_a``, ``rns_ct_b``
     - the constant-time pair (below)
   * - ``rns_fig_bconv``, ``rns_fig_ksip``, ``rns_fig_ksip_d16``,
       ``rns_fig_lincomb``, ``rns_fig_bconv_stream``,
       ``rns_fig_ksip_lat200``, ``rns_fig_lincomb_lat200``
     - the figure workloads, outputs checked like any other test

Cover points
~~~~~~~~~~~~

The RNS test plan's cover points are the cover properties of
``dv/bind/apy_rns_cover.sv``, bound into ``apy_rns_top``. They are listed
in ``dv/coverage/cover_points.txt`` after the engine's, so ``make coverage``
counts them from the Verilator runs of ``make rns-top`` and fails when one
is never hit. They read the manager port and the ports of the units (the
job unit inside the control unit, the DMA's read and write halves, the table
store, the MAC array and the output buffer). Two signals come from inside
the job unit, its valid jobs and busy slots, which the control unit's
checker already reads.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit when
     - Tests that hit it
   * - ``cover_rns_bconv_macs8`` and the other eleven of operation and MACS
     - the MAC array takes a block operation of a BCONV, KSIP, one-operand
       or two-operand LINCOMB job at MACS = 8, 16 or 32 (each label is
       compiled only into its own build)
     - ``rns_macs8``, ``rns_macs32``, ``rns_lincomb_one_macs8``,
       ``rns_lincomb_one_macs32`` and most tests at 16
   * - ``cover_rns_desc_error``, ``cover_rns_table_error``
     - a ``DESC_ERROR`` completion is queued, a table check fails
     - ``rns_desc_error``, ``rns_table_error``
   * - ``cover_rns_bus_error_table``, ``_read``, ``_write``
     - the DMA reports a table burst with an error response, a data or key
       read error, a write error
     - ``rns_bus_error``, the R4 tests, ``rns_marker_meets_answer``,
       ``rns_write_marker_held``
   * - ``cover_rns_abort_bconv``, ``_ksip``, ``_lincomb``
     - a job's stop rises while its ring is aborting and bursts are in
       flight on the manager port
     - ``rns_r4_abort_bconv``, ``_ksip``, ``_lincomb``, ``rns_abort_queued``
   * - ``cover_rns_rready_writeback``
     - RVALID high and RREADY low out of reset, which only a BCONV write-back
       does
     - the BCONV tests
   * - ``cover_rns_table_waits_slot``
     - both table slots busy and a third started job not yet finished by
       the MAC array
     - ``rns_fig_bconv_stream``, ``rns_r1_three_tables``,
       ``rns_random_rings`` and others with several jobs queued
   * - ``cover_rns_fence_wait``
     - the job next in line for reads has ``FENCE`` set and its fence is
       still closed
     - ``rns_fence``
   * - ``cover_rns_tile_ring_full``, ``cover_rns_key_fifo_full``
     - 64 tile reads or 16 key reads taken and not yet freed by the MAC
       array
     - tiles: BCONV tests with S of 4 or more (``rns_fig_bconv``,
       ``rns_bconv_s32_t64``, the R1, R3 and R4 BCONV tests); keys:
       ``rns_fig_ksip_d16``, ``rns_r2_ksip_strides``, ``rns_e64`` and other
       KSIP tests
   * - ``cover_rns_obuf_full``
     - eight finished blocks in the output buffer, not yet taken by the DMA
     - ``rns_obuf_full``, ``rns_n65536``, ``rns_e64``, ``rns_random_rings``
   * - ``cover_rns_marker_meets_answer``
     - the DMA reports a job's writes done in a cycle with a write response
     - ``rns_marker_meets_answer``, ``rns_random_rings``, the constant-time
       pair and others

The tile, key and output counts are kept by the cover module from the unit
ports, so they say that the store was full at the ports, not that the unit's
own count reached its limit.

Constant time
~~~~~~~~~~~~~

``rns_ct_a`` and ``rns_ct_b`` run one BCONV (N = 256, S = 4, T = 6), one KSIP
(D = 3, E = 3) and two LINCOMB jobs (E = 4 with two operands, E = 2 with one)
on one ring, with the same seed, so the same descriptors, tables, register
script and host-memory timing (profile 1, with random readies, gaps and
latencies). Their data and key words differ: uniform 32-bit words in
``rns_ct_a``, and words drawn from 0, 1, p - 1, p, 2^31 and 2^32 - 1 in
``rns_ct_b``. ``make rns-ct-compare`` runs both in the simulator, each writing
the handshake trace of the manager port (every AW, W, AR, R and B with its
cycle, address, length, ID, response and strobes, and every completion with
its status and cycle count), and ``dv/rns_perf_report.py`` fails unless the two
traces are identical. Both tests also check their outputs against the model
in ``make rns-top``.

Figures
~~~~~~~

The lane utilization counts the cycles in which ``mac_lanes_busy`` is high,
and the read-channel occupancy the cycles with an R handshake, each over the
window from the first R beat after the descriptor reads to the last write
response of a data burst. The figure tests run one ring with profile 0 (reads
due one to four cycles after their AR, every ready high), and the two
``_lat200`` tests repeat the read workloads with every read's first beat 200
cycles after its AR. ``make rns-perf`` writes the table to
``build/rns_top/results.txt``.

.. list-table:: Figures of ``make rns-perf``
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - BCONV lane utilization, N = 4,096, S = 4, T = 8, MACS = 16
     - at least 85%
     - 98.5% (9,216 of 9,355 cycles)
   * - KSIP read-channel occupancy, N = 4,096, D = 3, E = 8
     - at least 85%
     - 99.8% (36,868 of 36,935 cycles)
   * - LINCOMB read-channel occupancy, N = 4,096, E = 8, two operands
     - at least 85%
     - 99.3% (8,196 of 8,257 cycles)
   * - lane utilization, 16 BCONV jobs, N = 1,024, S = 4, T = 8, three
       tables in rotation
     - at least 85%
     - 99.5% (36,864 of 37,038 cycles)
   * - KSIP read-channel occupancy at a read latency of 200 cycles
     - reported
     - 61.1%
   * - KSIP read-channel occupancy, N = 4,096, D = 16, E = 8
     - reported
     - 97.0% (196,612 of 202,623 cycles)
   * - LINCOMB read-channel occupancy at a read latency of 200 cycles
     - reported
     - 60.4%

At a read latency of 200 cycles the sixteen read bursts in flight carry 128
beats, so about 64% is the most the port allows. In ``rns_fig_bconv`` RREADY
was low for 1,024 cycles, exactly 4S for each of the 64 units. At D = 16 the
first operation of a KSIP unit needs all sixteen key tiles for its b tiles,
so the a tiles are read only as the b tiles are freed, which costs about 3%
of the read channel against D = 3.

Results
~~~~~~~

Every one of the 43 tests passes in the simulator and in Verilator, and so do
the four runs from a random initial state and the constant-time comparison
(``make rns-test``). Five tests first failed and were
mended: ``rns_bus_error`` found that a W beat already shown could change its
strobes after a write error (the DMA now holds a beat's strobes until it is
taken) and that the stores' checker refused the beats of a stopped job's burst
that write nothing. ``rns_fence`` and the three ``rns_r4_abort`` tests failed
on their register scripts: the fence case polled for the wrong fetch count,
and the R4 cases held the port before the jobs' tables were read, so no data
read could issue. They now hold it once the tables are in, and the BCONV read
error falls on a late tile.

The DMA's write half once finished an end marker only when its count of
write responses equalled the marker's count. ``rns_marker_meets_answer``
makes the case that this missed. Its middle LINCOMB job stops on a read error
before it writes, so its end marker carries the count of the first job's
marker. The first job's only write is answered 1,500 cycles late, and the
third job's write, answered in order behind it, comes in the next cycle
(cycles 1,663 and 1,664), which is the cycle the first marker is done. On a
copy of the tree with the old line of ``apy_rns_dma_wr.sv`` restored::

    assign marker_done = marker_head_valid && (answered_q == marker_head.seq);

the second marker waited for the count to wrap. The test wrote one
completion of three, and its poll of ring 0's ``CQ_TAIL`` timed out at cycle
38,922, before the testbench's cycle watchdog (74,252 cycles) was reached.
With the line as it stands the test passes in 1,907 cycles.

The tighter port checks (*Top-level testbench, The RNS pipeline*) found no
fault in the 43 tests. We checked that they fire by running edited copies
of the vectors: with an empty ``stops.txt``, ``rns_r4_abort_lincomb`` fails on
its first beat without strobes; with the error tiles taken out of
``stops.txt``, ``rns_bus_error`` fails on a beat without strobes before its
job stopped; and with the first two tiles of a job's list swapped,
``rns_r4_abort_lincomb`` fails on a beat that skips eight others. With a
budget of three cycles a tile in place of four, ``rns_fig_bconv`` fails in its
first unit. With a limit of four rows for a table burst, ``rns_fig_bconv``
fails on its first table burst, and with seven beats for a tile,
``rns_smoke`` fails on its first data read.

The tests that run in both simulators end on the same cycle with the same
manager-port trace. Their line and branch coverage is part of
``make coverage``.
