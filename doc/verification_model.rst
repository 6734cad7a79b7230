Reference model
===============

The reference model is a transaction-level Python model of the whole block,
written with NumPy from the interface specification alone. It holds the
register file, the eight rings, the key memory with its tags and a sparse
image of host memory, and it runs every job instruction by instruction in
program order. Jobs take no time in the model. A job runs to its end as soon
as the ring rules allow it to be fetched, so every register value the model
gives is the value the block settles at. The top-level testbench reads the
vectors the model writes and never computes an expected value itself.

Structure
---------

The model lives in ``dv/model/apy_model``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``arith``
     - ``mont``, a bit-exact Montgomery reduction for cross-checks, prime and
       root search, the seed rule, NTT, INTT, PMUL, PADD, PSUB and BASEMUL
   * - ``isa``
     - instruction, descriptor and completion encodings
   * - ``memory``
     - host memory image with the expected-write log and error ranges, and
       the tagged key memory
   * - ``core``
     - one job on one core: fetch, ILLEGAL rules, slot written bits, key
       faults and the completion fields
   * - ``block``
     - registers, ring pointers and phase bits, fetch flow control, dispatch,
       release and reset
   * - ``scenario``
     - the test builder that drives the block model and writes the vectors
   * - ``programs``
     - programs shared by several tests

The transforms follow the layer equations of the specification literally, one
NumPy operation per layer. The arithmetic functions refuse inputs outside
[0, q), where the specification leaves the result unspecified. The core
checks the operands first: an instruction with one of them at or above q,
or with a used seed entry or f at or above q, leaves its destination slot
unspecified, and so does any instruction that reads such a slot. Moves keep
words exactly, so HLOAD and KLOAD of any 32-bit words followed by HSTORE are
still compared. A store of an unspecified slot is expected with an all-zero
mask, a KSTORE of one leaves its key lines unspecified for the owner's later
KLOAD and KEYSTORE, and a test that reads such a host beat back is refused.

Writing a test
--------------

A test is one file in ``dv/tests/cases``. It sets ``SEED``, ``CORES`` and
``LANES`` and defines ``build(scenario)``, which configures rings, places
data in host memory, submits jobs and waits for them. Each call emits the
register commands for the testbench and updates the model at the same time.
For example, the N = 64 mixed test is::

    def build(scenario):
        scenario.setup_ring(0, context=1, size=2)
        job = programs.mixed_job(scenario, 6)
        scenario.submit(0, [job])
        scenario.wait(0)

``wait`` polls ``CQ_TAIL`` until it reaches the model's count and then checks
``SQ_TAIL``, ``SQ_HEAD`` and the ring status. Moduli are random NTT-friendly
primes drawn from the test's seed, and psi is a random primitive root of the
needed order. The default f is 2^-L R^2 mod q, which takes INTT of a PMUL or
BASEMUL result back to the plain product. Unused seed entries are filled with
random residues, and the rest of the last program beat with an invalid
instruction, so a fetch or expansion that reads too far shows up.

``python3 dv/model/gen_vectors.py --out build/vectors --test all`` writes one
folder per test (``--test NAME`` for one, ``--list`` for the list).

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``mem_init.hex``
     - initial host memory, ``ADDR DATA`` per 32-byte beat, byte 0 in the
       last two hex digits
   * - ``regs.txt``
     - register script: ``W``, ``R``, ``P`` (poll), ``M`` (poll a word of
       host memory), ``I`` (wait for the interrupt), ``D`` (idle), ``X``
       (reset) and ``#`` comments
   * - ``expect_writes.txt``
     - every beat the block must write, ``ADDR DATA MASK``, in model order
   * - ``errors.txt``
     - address ranges that answer SLVERR (2) or DECERR (3)
   * - ``quiet.txt``
     - host ranges that no burst may touch after an error response, each
       with its failing transfer's range (see the testbench's *Bus error
       checks*)
   * - ``meta.txt``
     - ``cores``, ``lanes``, ``max_cycles`` and ``seed``
   * - ``model_log.txt``
     - every job with its instructions and outcome, for debugging only

Compare masks
-------------

A completion record is compared in full except where the specification leaves
a field open. The cycle count is masked (it is compared as zero for
``DESC_ERROR``), and the core field is masked when the build has more than one
core. The instruction index of an ``ABORTED`` record is masked as well. The
fault count, the first faulting line and its valid bit are always compared.
The first faulting line is the lowest-numbered line that faulted in the
earliest instruction with a fault.

Jobs of one ring that run on several cores finish in any order, and the
finishing order decides which completion entry each record lands in. The
write checker compares each entry in order, so such jobs are given the same
job tag and the same outcome. Their records then agree under the mask, the
phase bit follows from the entry, and each job's own result is checked
through the buffers it stores. For example, ``multicore_c8`` gives all eight
jobs of ring 3 the tag 0x5A030000.

A completion whose write meets an error range is still an expected write beat,
because the testbench checks every beat on the bus, but the model leaves host
memory unchanged there.

Outcomes the model refuses
--------------------------

Some outcomes depend on timing that the specification leaves free. Rather
than guess, the model raises ``AmbiguousTest`` and the generator stops. This
happens when

* two jobs of one ring may be in flight on different cores, or a
  ``DESC_ERROR`` descriptor is fetched behind a job of the same ring that is
  still running, and their records differ under the mask,
* jobs that may run together (of different rings, or of one ring on several
  cores) share host memory that one of them writes, or key lines in a way
  whose outcome depends on their order: jobs of one context race on any line
  that either writes, and jobs of two contexts only when both write a line
  that was free,
* a release may meet a running job of its context, or a line that a running
  job wrote and that still belongs to the released context,
* an abort may meet a job that the model ran to its end, or a job that must
  end by abort or reset fails or, for abort, faults on key memory,
* a bus error could race an instruction with a visible effect (a later
  independent store, or a store before the first transform of a job whose
  seeds fail), unless the test states that the KLOADs after the failing
  instruction issue before its error comes back (``past_error``), or that
  the error comes back before any later instruction can issue
  (``error_first``, which also writes ``quiet.txt``),
* a write of a job cut short by abort or reset meets an error range, or a
  failed ``KEYLOAD`` covers a line of another context,
* host data is placed where the block has already written, or the block
  reads after a reset what it wrote before it, or reads a beat that a job
  cut short may have written.

A job that meets both a bus error and an illegal instruction completes
``BUS_ERROR`` with the failing transfer's index (0 for the seeds), whichever
came first. The rule is ``stop_status`` in ``core``, and the search for
instructions that race a bus error ends at an illegal one, because nothing
after it runs and the status is the bus error's either way.

A buffer write that meets an error range puts every beat of the transfer on
the bus, stores none of the beats in error and ends the job with
``BUS_ERROR`` at that instruction. A ``KEYLOAD`` that meets one leaves each
line of its range free or owned by the job's context. The model marks those
lines unknown: another context reads them as zeros with a fault either way,
and a release or reset makes them known again.

Host memory only changes by the block's own writes during a test, because
the register script cannot write memory. A ring therefore gets fresh queue
addresses whenever it is enabled again, and a reused queue entry must hold
the same descriptor. Where a test needs new contents at an address that a job
reads, an earlier job stores them there, and the register script waits for
its completion before it submits the reader (``seed_change`` does this for
the seed tables).

Abort, reset and held jobs
--------------------------

The model has no time, so the scenario tells it which jobs are still running
when something happens to them. A job submitted with the fate ``abort`` ends
``ABORTED`` with its completion still written, and one submitted with the fate
``reset`` writes nothing at all. A job submitted with ``partial=True`` may be
cut anywhere: its host writes go to ``optional_writes.txt``, which the write
checker accepts at most once each and never requires, and the beats they touch
are unknown afterwards. Otherwise the job must run to its end and write no
host memory, so its cut point shows nowhere. An aborted job may read its own
key lines as long as nothing faults, so that its fault fields are zero. The script
makes sure the job is still running when the abort or reset arrives. It polls
``CORE_STATE`` for the job (the test gives the expected value, because the
model has no core state) and the job is long enough (at least 10,000 cycles
of transforms) that the few register accesses before the abort or reset
cannot outlast it. In the same way ``hold`` marks a ring whose fetched job
the script has seen pending on a core, which keeps the ring from being
``IDLE`` until the scenario waits for its completion.

Some tests stop a ring, or reset the block, so soon after ringing its doorbell
that the block may or may not fetch a job first. Such jobs are submitted with
``maybe=True``. Their host writes and completions go to the optional lists,
and the ring's ``SQ_HEAD``, ``CQ_TAIL`` and interrupt bit are not compared
until the ring is enabled again. ``wait_idle`` then waits for the stopped ring
to read ``IDLE`` whatever it fetched. For example, ``ctl_disable`` clears
``ENABLE`` between 0 and 2,500 cycles after the doorbell, and both outcomes
occur over its rounds.

Early consumption and timed faults
----------------------------------

``park_completions`` makes the testbench park the write responses of a
ring's completion records, and ``unpark_completion`` lets the oldest one
go. The model then keeps two counts per ring: the records written, which
give each record its entry and phase bit, and ``CQ_TAIL``, which passes an
entry only when its response is let go and sets the completion interrupt
bit then. ``wait_entry`` polls an entry's phase bit in host memory, as a
host does, so a test can write ``CQ_HEAD`` ahead of ``CQ_TAIL``. The fetch
rule counts the reservation from ``CQ_HEAD`` alone, as the specification
states it, so the model stays right when ``CQ_HEAD`` passes ``CQ_TAIL``.

``delay_range`` gives an address range a fixed latency in the testbench's
host memory, and ``clear_meetings`` and ``expect_meeting`` read the
testbench's count of key faults and DMA faults that reached a sequencer in
one cycle. A job submitted with ``past_error=k`` has k KLOADs after an
instruction that meets a bus error issue before the error comes back, so
their faults count in its completion. ``fault_meet`` uses this where the
error is a store's write response, which comes back long after the KLOAD
has issued.

``hold_port`` lets the testbench's host memory hold bursts until a given number
are outstanding and then freeze the port, and ``wait_frozen`` waits for that
point when the script's own accesses start the bursts. ``stream_jobs`` builds a
run of short jobs on one ring for the cores-busy tests.

Checks of the model
-------------------

``dv/model/test_model.py`` runs under pytest or on its own and takes a few
seconds.

.. list-table::
   :header-rows: 1

   * - Check
     - Against
   * - NTT at N = 64, 256, 1,024 and 4,096 for q = 7681, 12289, 8380417
       and the largest prime below 2^31 with 2^13 dividing q - 1
     - ``galois.ntt`` of the input twisted by psi^i, after bit reversal
   * - incomplete NTT (q = 3329 with L = 7, and two more)
     - two twisted ``galois.ntt`` transforms of size N/2 on the even and odd
       coefficients
   * - INTT after NTT
     - the input, with f = N^-1 R (and x R with f = N^-1 R^2)
   * - INTT of PMUL of two transforms, INTT of BASEMUL
     - schoolbook product mod X^N + 1, and once galois polynomial arithmetic
   * - ``mont`` and the lane's reduction steps
     - a * b * R^-1 mod q from Python integers, q from 3 to 2^31 - 1
   * - seed rule
     - psi^brv(k) R mod q for L from 5 to 12
   * - encodings, descriptor checks, ILLEGAL rules, key tags, ring registers
       and release refusals, interrupt bits on completion errors, abort,
       reset and held jobs
     - tables taken from the specification
   * - every test case
     - builds and writes well-formed vectors

The tests use f = 2^-L R after a plain transform and 2^-L R^2 after PMUL or
BASEMUL. With L = log2 N this is the N^-1 R of the specification, and after an
incomplete transform 2^-L takes the place of N^-1.

What the model leaves out
-------------------------

The model has no notion of cycles, so it gives no cycle counts, utilization
or latency, and it does not check that timing is independent of data. The
``ct_a``, ``ct_b``, ``dr9_new_modulus`` and ``sr6_small_then_large`` tests
only supply the inputs for such measurements. The model does not cover bus
errors on buffer writes or on ``KEYLOAD``, or ``CORE_STATE`` beyond zero for
an idle core and for cores at or above ``CORES``. It covers abort only for
jobs that write nothing but their completion, which are known to be running
when the abort arrives, so it never checks the zero-strobe beats of an aborted
write burst or a job that reaches its end as the abort arrives. The order of
completions among the jobs of one ring on several cores is not checked, only
that each entry holds one of them.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it covers
   * - ``job_n64``, ``job_n256``, ``job_n1024``, ``job_n4096``
     - 1 core, 2 lanes
     - HLOAD, KEYLOAD, KLOAD, two NTT, PMUL, INTT, PADD, PSUB, HSTORE,
       KSTORE and KEYSTORE in one job, random q, buffers across 4 KiB
       boundaries and above 4 GiB
   * - ``q_max``
     - 1, 2
     - largest q below 2^31 with 2^13 dividing q - 1, inputs all 0, all q - 1
       and mixed extremes
   * - ``incomplete_basemul``
     - 1, 2
     - L = log2 N - 1 with BASEMUL, Kyber (3329, psi = 17) and random q
   * - ``alt_moduli``
     - 1, 2
     - six back-to-back jobs alternating two moduli
   * - ``seed_reuse``
     - 1, 2
     - one seed address read with L = 7 and L = 8 (design-review case 3)
   * - ``desc_error``
     - 1, 2
     - every ``DESC_ERROR`` rule, then valid jobs with q = 3, q = 2^31 - 1 and
       an incomplete transform
   * - ``illegal``
     - 1, 2
     - every ILLEGAL rule, with earlier stores that must finish and later ones
       that must not
   * - ``ignored_fields``
     - 1, 2
     - unused instruction fields set to ones and noise
   * - ``dr1_stale_slot``
     - 1, 2
     - design-review case 1, before and after a reset
   * - ``dr2_keyload32``
     - 1, 2
     - design-review case 2, 32-line KEYLOAD then KLOAD and KEYSTORE
   * - ``dr2_two_contexts``
     - 2, 2
     - design-review case 2 with two contexts on two cores at once
   * - ``key_faults``
     - 1, 2
     - foreign and free lines: zeros, dropped writes, counts and first line
   * - ``release``
     - 1, 2
     - refusals (context 0, bound context, reset sweep, release sweep) and a
       release that frees lines for another context
   * - ``ring_wrap``
     - 1, 2
     - two-entry ring, fetch held by a full completion queue, phase bits
   * - ``ring_config``
     - 1, 2
     - field widths, unmapped addresses, refused enables and configuration
       writes, ENABLE written again to an enabled ring, writes to read-only
       registers, ``CORE_STATE`` past ``CORES``, pointer clearing
   * - ``ring_bus_error``
     - 1, 2
     - DECERR on a descriptor beat and SLVERR on a completion write: ring
       ``ERROR``, interrupt error bit, ``SQ_HEAD`` held or ``CQ_TAIL``
       advanced, no further fetch, another ring unaffected, recovery by
       enabling again
   * - ``irq``
     - 1, 2
     - completion interrupt, a masked ring, W1C clearing
   * - ``bus_error``
     - 1, 2
     - SLVERR on a buffer and a program beat, DECERR on seeds
   * - ``bus_error_store_illegal``
     - 1, 2
     - HLOAD, HSTORE with SLVERR on its last burst, then opcode 0x00:
       ``BUS_ERROR`` at index 1
   * - ``bus_error_fetch_illegal``
     - 1, 2
     - SLVERR on an HLOAD's last burst before opcode 0x00, and DECERR on seeds
       with opcode 0x00 first: ``BUS_ERROR`` at index 0
   * - ``quiet_after_error_hstore``, ``quiet_after_error_kstore``,
       ``quiet_after_error_keystore``, ``quiet_after_error_keyload``
     - 1, 2
     - N = 4,096, reads answered after 2 cycles: KLOAD of the context's own
       lines, HLOAD whose first burst answers SLVERR, then an instruction
       waiting for the KLOAD that must never issue (``quiet.txt``); a
       KEYSTORE of the free lines afterwards reads zeros with 256 faults
   * - ``operands_above_q``, ``operands_above_q_c2``
     - 1, 2 and 2, 2
     - key lines and host words of any 32-bit value through KLOAD, HLOAD,
       PMUL, PADD, PSUB, NTT and INTT with q = 7,681, stores expected with
       any data, then exact jobs on the same cores
   * - ``buffer_order``
     - 1, 2
     - HLOAD after HSTORE to the same buffer and offset, after a partly
       overlapping HSTORE, and after KEYSTORE, at N = 256 and 1,024 over
       stale data (the testbench delays write responses)
   * - ``seed_change``
     - 1, 2
     - one seed address and q for three transforms, the seeds rewritten
       between them by a job's HSTORE and by KEYSTORE
   * - ``key_misaligned``
     - 1, 2
     - KEYLOAD and KEYSTORE 32 but not 64-byte aligned, across 4 KiB, with
       stores before that finish and key writes after that must not happen
   * - ``layers_alternate``
     - 1, 2
     - N = 256 with L = 8, 7 (BASEMUL) and 8 on one seed address, then
       N = 1,024 with L = 10 and N = 4,096 with L = 12 on another, one q
   * - ``ct_a``, ``ct_b``
     - 1, 2
     - identical descriptors, programs, key lines and addresses with other
       coefficients, seeds and keys, for the constant-time comparison
   * - ``lanes4_mixed``, ``lanes8_mixed``
     - 1, 4 and 1, 8
     - the mixed program at N = 64, 256, 1,024 and 4,096
   * - ``lanes4_basemul``, ``lanes8_basemul``
     - 1, 4 and 1, 8
     - ``incomplete_basemul`` on four and eight lanes
   * - ``dr4_basemul_n64_l4``, ``dr4_basemul_n64_l8``
     - 1, 4 and 1, 8
     - design-review case 4: transforms and BASEMUL at N = 64, BASEMUL next
       to an NTT
   * - ``lanes2_basemul_n4096``
     - 1, 2
     - incomplete transforms and BASEMUL at N = 4,096
   * - ``interleave_pairs_l2``, ``_l4``, ``_l8``
     - 1, 2 / 4 / 8
     - two instructions back to back: NTT and NTT, NTT and PMUL, INTT and
       INTT on different slots, and pairs with a RAW, WAR or WAW slot hazard,
       a load, store or KLOAD beside a transform, BASEMUL beside an NTT
   * - ``interleave_random_l2``, ``_l4``, ``_l8``
     - 1, 2 / 4 / 8
     - random legal programs of about 36 instructions over every
       instruction, overlapping buffer offsets and key ranges, N = 64 to 256
   * - ``multicore_c2``, ``_c4``, ``_c8``, ``_c16``
     - 2, 2 / 4, 4 / 8, 4 / 16, 4
     - one KEYLOAD job per ring, then 16, 32, 64 and 64 jobs across eight rings
       doing KLOAD, NTT, PMUL, INTT and HSTORE on the resident keys
   * - ``dr6_full_queue``
     - 4, 4
     - design-review case 6: a two-entry ring whose host does not consume
       holds two more descriptors unfetched while another ring's twelve jobs
       complete, then lets them through
   * - ``sr1_config_held``
     - 1, 2
     - second-review case 1: with a fetched job pending on the core, the
       disabled ring refuses configuration writes and enable, and the release
       of its context is refused, then both are accepted once it completes
   * - ``dr7_abort``
     - 1, 2
     - design-review case 7 and second-review case 4: a ring aborted while
       its job runs, with the other ring's job pending, before and after a
       promotion; ``ABORT`` to a disabled ring
   * - ``reset_traffic``
     - 2, 2
     - reset with four N = 4,096 jobs resident and loads in flight, register
       accesses from the first cycle after it, keys gone, fresh jobs correct
   * - ``dr9_new_modulus``
     - 8, 4
     - design-review case 9: sixteen N = 4,096 HLOAD, NTT, HSTORE jobs, each
       on its own modulus, for the utilization figure
   * - ``sr6_small_then_large``
     - 1, 4
     - second-review case 6: an N = 64 job, then N = 4,096 on a new modulus
   * - ``ring_consume_early``
     - 1, 2
     - a two-entry ring of twelve jobs whose host consumes each entry as its
       phase bit turns new, with the record's write response parked until
       then: ``CQ_HEAD`` ahead of ``CQ_TAIL``, one descriptor let through
       per consumed entry, ``CQ_TAIL`` and the interrupt waiting for the
       response
   * - ``fault_meet``
     - 1, 2
     - a KLOAD fault meeting an HSTORE's SLVERR and a KEYSTORE's key fault
       in one cycle, swept over 20 delays each: ``BUS_ERROR`` at the store
       with the KLOAD's faults, and the earlier instruction's first line
   * - ``ctl_choice_meets_drop``
     - 1, 2
     - 24 rounds of invalid descriptors whose read of entry 0 to 5 fails,
       each on fresh queues

The tests ``ct_a`` and ``ct_b`` share their seed, so the testbench draws the
same response timing for both, and their register scripts differ only in the
first comment line. Every address, burst and register access is the same, so
their completion cycle counts and the address and handshake trace of the
manager port must match cycle for cycle. Only data differs.

Three tests rely on the testbench as well as on the block. ``release`` writes
``RELEASE`` in the third register access after a reset and expects a refusal,
and ``reset_traffic`` reads ``RESET_SWEEP_BUSY`` as one in its third access,
so those accesses must end within the 256-cycle reset sweep. ``release`` and
``dr1_stale_slot`` read after a reset only what ``mem_init.hex`` placed, so
the testbench may keep or reload memory at reset, but must not clear it.

Apiary-RNS
----------

The RNS block has its own part of the model, written from the *Apiary-RNS
interface specification*. We reuse the engine's register file, rings, phase
bits, abort handling and host memory, and replace the job itself. ``rns``
holds the descriptor and table encodings and checks, the arithmetic and the
units of a job with their reads and writes in issue order. ``rns_scenario``
holds ``RnsBlock`` (the engine's block without contexts, cores or sweeps,
with the RNS ``ID`` and ``CONFIG``) and ``RnsScenario``, the test builder with
``bconv``, ``ksip`` and ``lincomb`` jobs, their tables and data. The engine's
block and scenario name their descriptor, completion and block types as
class attributes, so the RNS classes only override what differs.

A job runs as the block would run it alone. Its table is read and checked,
every result limb is computed from the inputs as they are before the job
writes, and the output tiles are written unit by unit in the order of the
specification. Each result word is the reduction of an exact sum of Python
integers (Montgomery step, six masked subtractions, low 32 bits), so key
words at or above p give exactly the defined value. Its tests are the files
``dv/tests/cases/rns/rns_*.py``, and ``python3 dv/model/gen_vectors.py
--block rns --out build/rns_vectors --test all`` writes their vectors, one
folder per test. A test sets ``SEED``, and may set ``MACS`` (16 without it)
and ``READ_LATENCY`` (a pair of cycles).

For example, the smoke test is::

    def build(scenario):
        scenario.setup_ring(0, size=2)
        job = scenario.lincomb(64, scenario.moduli(3), operands=2)
        scenario.submit(0, [job])
        scenario.wait(0)

RNS vectors
~~~~~~~~~~~

The vector files have the same names, formats and meaning as the engine's,
so the engine's host-memory model, register driver and write checker read
them unchanged. ``regs.txt`` uses the same commands and testbench registers
(``TB_PROFILE``, ``TB_HOLD``, ``TB_RELEASE``, the watch registers and the
register pair).

.. list-table::
   :header-rows: 1

   * - File
     - RNS use
   * - ``mem_init.hex``
     - descriptors, tables and the data and key tiles
   * - ``regs.txt``
     - the register script; a test sets its traffic profile by a
       ``TB_PROFILE`` write, otherwise the seed chooses it
   * - ``expect_writes.txt``
     - every data write beat and completion record, in the order the block
       issues them (per address, the order is the order of the writes)
   * - ``optional_writes.txt``
     - beats of a stopped job (abort, reset or bus error), each written at
       most once with the model's data or with ``WSTRB`` zero
   * - ``errors.txt``
     - ranges that answer SLVERR (2) or DECERR (3), on table, data, key or
       output tiles
   * - ``meta.txt``
     - ``macs``, ``max_cycles`` and ``seed`` always; ``read_latency_min``
       and ``read_latency_max`` (cycles from AR to the first R beat, both
       ends included) only where the test fixes the read latency, which then
       replaces the profile's read latency for the whole test
   * - ``model_log.txt``
     - every job with its sizes, table and outcome, for debugging only
   * - ``stops.txt``
     - every job that may stop before its last write: a line ``job CAUSE
       RING BEATS ERRORS`` (cause ``abort``, ``maybe``, ``reset`` or
       ``error``), then its optional beats in write order, one ``beat
       ADDRESS`` line each, then one ``error ADDRESS`` line for each tile of
       the job that answers with an error

``meta.txt`` has no ``cores`` or ``lanes`` line, and a testbench built with
another ``MACS`` than the file's must refuse the vectors. The results never
depend on ``MACS``, so only the tests that exercise a build name 8 or 32.

A completion record is compared in full (tag, status, phase and the zero
words) except word 4, the cycle count, which is masked. It is compared as
zero for a ``DESC_ERROR`` job, which never starts. The record of a job that
ends ``ABORTED`` is compared in the same way, and so is one that ends
``BUS_ERROR`` or ``TABLE_ERROR``.

The figure tests are ``rns_fig_bconv``, ``rns_fig_ksip``, ``rns_fig_ksip_d16``,
``rns_fig_lincomb`` and ``rns_fig_bconv_stream``, and ``rns_fig_ksip_lat200``
and ``rns_fig_lincomb_lat200`` repeat the two read-channel workloads with
``read_latency_min`` and ``read_latency_max`` at 200. Each figure test runs
one ring with the jobs of its workload and nothing else, with traffic
profile 0 set by the script before the first job.

Stops and refusals
~~~~~~~~~~~~~~~~~~

A bus error stops a job at a point that depends on timing, so the model
splits its writes into expected and optional beats:

* a table read error ends the job with ``BUS_ERROR`` and no data traffic,
* a data or key read error in unit u makes every write of the units before
  u optional, and the units from u on write nothing,
* a write error makes the writes up to the failing tile expected (they were
  all issued whole before its response) and every later write optional.

A write error in a unit before that of a read error of the same job has no
fixed outcome, and the model refuses it. A job cut short by abort or reset is
handled as in the engine (``fate``, ``partial`` and ``maybe``), and all its
writes are optional.

The specification says more about these optional beats than that each may
come. A stopped job issues no new burst, and the bursts it has issued finish
with ``WSTRB`` zero on the beats not yet sent. Writes are issued in the job's
order, so the beats that carry strobes are a prefix of the optional beats in
that order, and the rest either do not come or come without strobes. The
model therefore lists each such job in ``stops.txt`` with its optional beats
in order and the tiles whose error response stops it, and the testbench holds
the job's beats to that prefix (see *Top-level testbench, The RNS pipeline*).
A job cut by reset never stops, so all of its beats that come carry strobes.
For a read error in unit u the list starts at the first write of the job, as
before, because the specification does not bound how far a job's reads run
ahead of its writes. The data of each beat is still checked against the
model's.

Jobs are ordered in host memory only by ``FENCE``. Until the scenario has
waited for its ring, a job stays in flight, and the model refuses a later job
that reads its table from an earlier job's writes, reads or writes what an
earlier job writes without ``FENCE``, or writes what an earlier job reads. A
job's output may overlap the inputs of its own unit only.

Checks of the RNS model
~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/test_rns_model.py`` runs alone, under pytest, or from
``test_model.py``, so ``make model-test`` runs it. Its expected values do not
come from the model's datapath.

.. list-table::
   :header-rows: 1

   * - Check
     - Against
   * - reduction of any 68-bit sum
     - the specification's steps on scalar Python integers, and
       V * 2^-32 mod p for every B below p
   * - R5, KSIP with words 2^32 - 1 at p = 3 and on large moduli
     - the same scalar steps (0xFFFFFF42 for one product at p = 3)
   * - BCONV at S = 1, 4, 8 and 32
     - CRT on Python integers: every out_j is X mod p_j for one exact lift
       X = x + e Q with 0 <= e < S
   * - KSIP and LINCOMB
     - sums of products times 2^-32 mod p, and a u + b v mod p with plain
       u and v
   * - descriptor and table rules, completion layout, bus errors, FENCE,
       ordering refusals, abort, registers
     - the specification's lists, rule by rule
   * - hybrid key switch
     - decryption (below)

The key switch is CKKS-style at N = 64, with four 29-bit to 30-bit primes in
Q, two 31-bit special primes in P and dnum = 2 digits of two primes. A
message of 41-bit coefficients is encrypted under s with c1 uniform, and the
key-switching key to s' is b_j = -a_j s' + e_j + P g_j s mod PQ. ModUp of
each digit of c1 runs as a BCONV job, the inner product as one KSIP job on
the transformed digits and keys (keys in Montgomery form, transforms from the
engine's model), and ModDown of each product as a BCONV job from P to Q
followed by a LINCOMB job with u = P^-1 and v = -P^-1. The switched
ciphertext decrypts under s' to the message with an error below 2^16 (27 at
the test's seed).

RNS tests
~~~~~~~~~

The constant-time pair takes its jobs from ``constant_time_jobs`` in
``rns_scenario``. Sizes, addresses, moduli and tables come from the test's seed
alone, and data and key words from a second generator keyed by the variant, so
``rns_ct_a`` and ``rns_ct_b`` share every public field and differ in secret
words only. Their register scripts are identical.

Every test runs at ``MACS`` = 16 unless the table says otherwise. Data words
are random residues of their modulus unless stated, and reserved table words
are random.

.. list-table::
   :header-rows: 1

   * - Test
     - Purpose
   * - ``rns_smoke``, ``rns_bconv_smoke``, ``rns_ksip_smoke``
     - one job of each operation at N = 64
   * - ``rns_lincomb_one_operand``
     - LINCOMB with one operand, its unused polynomial stride misaligned
   * - ``rns_macs8``, ``rns_macs32``
     - one job of each operation on the MACS = 8 and 32 builds
   * - ``rns_modulus_max``
     - the largest primes below 2^31 with data words 0, p - 1 and
       2^32 - 1 in every operation
   * - ``rns_bconv_s32_t64``
     - S = 32 to T = 64 (a 304-row table) and back, N = 64 and 128
   * - ``rns_bconv_s1``
     - S = 1, bound by its writes, to T = 16 and T = 1
   * - ``rns_n65536``
     - N = 65,536 with BCONV S = 2, T = 1 and one-operand LINCOMB
   * - ``rns_e64``
     - LINCOMB and KSIP over 64 limbs
   * - ``rns_r1_three_tables``
     - R1: seven BCONV jobs, N = 1,024, S = 4, T = 8, three tables in
       rotation
   * - ``rns_r2_ksip_strides``
     - R2: KSIP with D = 1, 3 and 16, strides above N words and different
       in every group, and key polynomials between the digits' limbs
   * - ``rns_r3_bconv_s1``, ``rns_r3_bconv_s4``, ``rns_r3_bconv_s32``
     - R3: two BCONV jobs each at read latencies of 10 to 60 cycles
   * - ``rns_r4_abort_bconv``, ``rns_r4_abort_ksip``,
       ``rns_r4_abort_lincomb``
     - R4: abort, then a read error, each with 16 read bursts held, and
       another ring's job behind it that must complete correctly; the BCONV
       test adds a read-error round whose failing burst is one of the
       sixteen held
   * - ``rns_r5_full_range_keys``
     - R5: KSIP with key words in all of 32 bits, p = 3 to 2^31 - 1
   * - ``rns_fence``
     - fenced jobs read what the job before them wrote, on one ring and
       across two
   * - ``rns_desc_error``
     - every descriptor rule, with good jobs between
   * - ``rns_table_error``
     - every table rule, and reserved words out of range that are ignored
   * - ``rns_bus_error``
     - SLVERR and DECERR on table, data, key and write traffic
   * - ``rns_abort_queued``
     - abort of fetched jobs waiting behind another ring's job, and of jobs
       just queued
   * - ``rns_reset_mid_job``
     - reset with bursts in flight, an access in the first cycle after it,
       then new jobs
   * - ``rns_random_rings``
     - sixteen random jobs on four rings
   * - ``rns_registers``
     - registers that read zero, ``CONTEXT`` and ``RELEASE`` writes, a ring
       enabled without a context, the interrupt
   * - ``rns_ignored_fields``
     - reserved bits, unused group fields, and limbs whose addresses wrap
       past 2^64
   * - ``rns_lincomb_one_macs8``, ``rns_lincomb_one_macs32``
     - LINCOMB with one and two operands on the MACS = 8 and 32 builds
   * - ``rns_write_marker_held``
     - a job's end marker reaches the DMA with sixteen write responses held,
       one of them SLVERR
   * - ``rns_marker_meets_answer``
     - two end markers of one write count, the first done in the cycle a
       later job's write is answered
   * - ``rns_obuf_full``
     - the output buffer fills while the port is frozen with sixteen writes
       outstanding
   * - ``rns_ct_a``, ``rns_ct_b``
     - the constant-time pair: one job of each operation on the same
       descriptors, data and key words uniform in one and extreme in the
       other
   * - ``rns_fig_bconv``, ``rns_fig_ksip``, ``rns_fig_lincomb``,
       ``rns_fig_bconv_stream``, ``rns_fig_ksip_d16``,
       ``rns_fig_ksip_lat200``, ``rns_fig_lincomb_lat200``
     - the figure workloads (above)

What the RNS model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model has no cycles, so it gives no cycle counts, utilization or
occupancy, and it cannot tell whether a queued job had started when its ring
was aborted. Such a job's writes are optional, so a block that reads or
writes for a job that had not started passes as long as it writes the
model's data. The ``RREADY`` rules, burst sizes and outstanding limits are
checks of the testbench, not of the model.
