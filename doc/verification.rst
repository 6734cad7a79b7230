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
   * - Montgomery reducer, constant-time miter, tag isolation, network order
       and progress
     - not yet in the repository
     - not run (see the known issues)

Every top-level test runs in the simulator. Verilator runs the tests whose
build has at most two cores, because its compile time grows with the core
count (about nine minutes at eight cores).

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
and every top-level test whose build has at most two cores) and counts, over
``rtl/*.sv``, every source line inside a Verilator line or branch coverage
point and every arm of an if, ternary or case. The target is 90% of lines and
90% of branches. Exclusions, each with its reason, are in
``dv/coverage/exclude.txt``, and the test plan's cover points (SVA ``cover
property`` in ``dv/bind/apy_cover*.sv``) are listed in
``dv/coverage/cover_points.txt``. Code that only the four-, eight- and
sixteen-core builds elaborate is not counted. A cover point that no test hits
fails the target unless it is listed in ``dv/known_failures.txt`` and in the
known issues.

What is not checked yet
-----------------------

The test list above is what runs. No proof runs yet. Gaps that
are known stand in the known issues of the README.
