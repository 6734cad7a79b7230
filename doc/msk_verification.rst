Apiary-Mask verification plan
=============================

Apiary-Mask is checked against a transaction-level reference model written in
NumPy from the *Apiary-Mask interface specification*, by a verifier who read
only that specification and the top's port list. The model is a part of the
engine's model. It reuses the engine's transforms, Montgomery product, rings,
dispatch, host memory and test builder by import, and adds the Trivium
streams, the mask reduction, the mask order, the keying rules and the masked
core. Given a host memory image, the register script, the entropy words and
``RESEED_INTERVAL``, it gives every host write the block must make, data and
completion records.

The top-level testbench (``dv/msk_tb``) reuses the engine's host memory model,
AXI4-Lite driver, write checker and protocol checkers, and adds an entropy
source and a checker of the manager port's share order. Every write beat is
compared bit for bit with the model's, except the stores of masks left to
timing, which are checked by range and share sum.

Reference model
---------------

The model runs each job to its end as soon as it is fetched, in fetch order,
as the block runs one job at a time. The masked core keeps both shares of the
three slots and runs every instruction on both, exactly as the table of
*Jobs and programs* gives it. Transforms, PADD and PSUB call the engine's
functions once per share.

Masks come from the mask unit. It holds 2 * ``LANES`` Trivium streams, keyed
from 10 * ``LANES`` entropy words, and hands out masks per lane in increasing
coefficient order, stream 2l for r and 2l + 1 for r'. A stream's 64-bit words
are reduced with the taking job's q, as floor((x_hi * q + floor(x_lo * q /
2^32)) / 2^32), which equals floor(x * q / 2^64) and fits in 64-bit integers.
Trivium runs 64 steps at a time on Python integers, which is exact because no
tap lies in the first 64 bits of a register.

Keying follows *Masks*. A keying takes its words when the first job that needs
it issues, which gives the same words as a block that keys at once, because
words are used in the order they were accepted. A job counts as started at its
first legal instruction. When a started job ends, the keys drop if it did not
end ``OK`` (``ABORTED`` included) or if ``RESEED_INTERVAL`` jobs (0 taken as 1)
have started under them. Every reset starts a new list of entropy words, so
words the block took ahead of a reset never shift the model.

A job that meets a bus error and an illegal instruction completes
``BUS_ERROR``, whichever the block met first. So the model stops at an
illegal instruction after a failing transfer, or before a transform when the
seeds fail, and reports the bus error with its own index.

Some outcomes depend on timing, and unless a test leaves its masks to timing
(below) the model refuses to build a test that meets one (``AmbiguousTest``):

* A seed transfer that fails while an instruction before the program's first
  transform may already have issued. Whether that job started decides whether
  the keys drop, so every mask taken afterwards in the same reset period is
  refused. The same holds for a program beat other than the first. A program
  whose first beat fails starts nothing.
* Jobs of two rings queued at the same time, unless neither takes masks and
  ``RESEED_INTERVAL`` is 1. Their start order depends on timing, and it
  decides which masks each job takes and when the keys drop.
* A job that may or may not be fetched before a ring stops, except when a
  reset follows.
* A job whose program or seeds an earlier job of the same run may still
  write, because those are read ahead.

After a failing transfer, the instructions up to the first one that waits for
it (by slot, buffer or mask order) may have issued before the error response,
and so may every instruction ahead of a failing program beat, or ahead of the
first transform when the seeds fail. The model runs them on copies of the
slots. A store among them may write any of its beats, so they go into
``optional_writes.txt``, and later reads of those beats are refused. No burst
of a later instruction may be offered after the error response, whether it
issued before or not, and for a program or seed error no burst of any
instruction. The model lists each such host range in ``quiet.txt`` with the
range of the failing transfer (the failing share, program beat or seed table).
A range that meets the failing transfer's own is left out, because the bus
cannot tell the two apart. For a data transfer the line also asks for zero
strobes and zero data on the later instruction's write beats first offered
after the error response. The specification does not say which instructions
are later than a program or seed transfer, so those lines leave the strobes
open.

A transfer among the instructions that may issue can fail as well, and its
error may come back before or after the first one. The model then leaves the
completion's instruction index open, because the specification does not say
which of the two it names, and ends the instructions that may issue at the
first one that waits for either. The host ranges after the second transfer
go into ``quiet.txt`` with its own failing range too, marked so that the
testbench does not require its error, since that transfer may never issue.
Such a store's beats are all optional, the ones in error included.

An abort that arrives after a job's error response and before the job has
drained ends the job ``ABORTED``. A test says so with ``after_error`` on an
aborted submission. All the job's writes are then optional, and the quiet
ranges of its later instructions stay in force.

A job whose start is open may drop the keys when it ends, so the entropy list
of its reset period holds one spare keying for each such job.

Masks left to timing
~~~~~~~~~~~~~~~~~~~~

Two masked jobs of different rings start in the order their descriptors were
fetched, so which masks each takes is up to timing, and so is the number of
keyings when the interval is above 1 or a job fails. The specification still
fixes a good deal about such a run. Every share is in [0, q), the two shares
of a stored slot sum mod q to the engine's result on the unmasked operands,
a public or unmasked store is exact, every job completes with its status in
its own ring, and the share order on the bus holds.

A test says so with ``free_masks()``, which holds until the next reset. The
model still runs each job in fetch order with masks of its own choosing, and
marks every slot whose shares depend on a mask taken in that period. A mark
follows the data through ``PADD``, ``PSUB``, the transforms and further
products, and is cleared by ``UNMASK`` or by a load of exact data. A store of
a marked slot goes into ``expect_writes.txt`` with a mask of zero, so the
write checker only counts the beat, and each beat goes into ``sums.txt``
with its modulus and the share sum of each of its eight words. A store of
share 0 alone is listed for the range check only. A masked load of such a
store marks its slot again, because any sharing of the same values gives the
same sums. Completion records, registers, the interrupt and every unmarked
store are compared bit for bit as before.

In that period the entropy check is a lower bound. A keying serves at most
the largest interval written in the period and ends after a started job that
did not end ``OK``, so the jobs that surely started and ended give a lower
bound on the number of keyings. Aborted jobs, jobs that may not have been fetched and
jobs whose start is open count in neither. The entropy list holds one spare
keying for every job fetched in the period, so that no order of the jobs
runs the source dry. An entropy limit is refused in such a period.

With ``free_masks()`` the model accepts jobs of several rings side by side at
any interval, masks taken after a seed or program error whose start is open,
and masked jobs that may or may not be fetched before their ring stops. It
still refuses a store of a marked slot that may issue before a bus error
returns, a program or seeds
that an earlier job may still write or that hold marked stores, and a public
load (shares = 1) of a marked share, whose value alone the specification
leaves open.

Checks of the model
-------------------

``make msk-model`` runs ``dv/model/test_msk_model.py``.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Trivium
     - four of the eSTREAM test vectors of Trivium with an 80-bit key and an
       80-bit IV (Set 1 vectors 0 and 9, Set 2 vector 0, Set 6 vector 0, the
       first 16 stream bytes), and 64-step words against a one-step
       implementation of the cipher's equations
   * - bit order of keys and streams
     - the eSTREAM vectors list K1 as the most significant bit of the last
       key byte and z1 as the least significant bit of the first stream byte.
       The test maps their keys to entropy words through E and checks the
       specification's K, IV and word bits
   * - mask reduction
     - against exact integers at q = 3, 17, 3,329, 8,380,417, 2^31 - 1 and a
       random prime, on 2,000 random words and the extremes
   * - mask order, keyings and moduli
     - a scalar reference in Python integers (one Trivium step at a time,
       coefficient by coefficient) runs six jobs on alternating moduli
       (7,681, 2^31 - 1, 3, 8,380,417, 12,289) at ``LANES`` = 1, 2 and 4 and
       intervals 4, 3 and 2, with one job stopped ``ILLEGAL`` after its
       products, and must give every stored share
   * - sums against the engine
     - for every instruction, ``PMUL a, a``, ``PADD`` and ``PSUB d, a, a``,
       ``REFRESH`` and ``UNMASK``, at three moduli and ``LANES`` = 1, 2 and
       4, the sum of the stored shares equals what the engine's model stores
       for the unmasked program; the same for the signing sequence at N =
       256, q = 8,380,417, and for 36 random programs (12 at each ``LANES``
       under shared keys) against an unmasked run of the engine's functions
   * - distribution
     - at q = 17 and N = 64, 300 keyings each for secrets 0 and 9 with a
       fixed input sharing: share 0 and share 1 of ``PMUL`` (public
       operand), share 0 of ``PMUL a, a`` and both shares of ``REFRESH``
       are each uniform (chi-square below 39.25, 16 degrees of freedom,
       p = 0.001), and the two secrets' outputs are not told apart by the
       2 by 17 chi-square test at the same bound; seeds are fixed
   * - keying rules
     - the example of *Masks* at every ``LANES``, jobs that never start
       (``DESC_ERROR``, ``ILLEGAL`` at 0, program error on the first beat),
       abort while waiting for keys, interval 0, reset
   * - masks left to timing
     - two rings' masked jobs: stores of marked slots uncompared and listed
       with share sums that match the stored data, unmasked stores exact, a
       masked reload of a marked store listed, a public load of a marked
       share refused; the lower bound on keying words at interval 3 with an
       aborted job, and its end at reset
   * - descriptor, instructions, errors, registers, completion record
     - every ``DESC_ERROR`` and ``ILLEGAL`` kind, the field layout, bus errors
       in each transfer, a bus error with an illegal instruction behind it,
       a second load or store that may fail behind a failing one (index
       open, its quiet ranges marked, its beats optional), the strobe flags
       of program errors, an abort while a job drains after a bus error,
       register values, the record's words and cycle count
   * - vectors
     - every Mask test case builds and its files parse

Top-level testbench
-------------------

The testbench top ``tb_msk_top`` instantiates ``apy_msk_top`` at ``LANES``
from the ``APY_MSK_LANES`` define and runs the register script of one test
folder. It is run by ``dv/run_top.py --block msk`` in the simulator and in
Verilator, which measures line and branch coverage, one build for each
``LANES`` found in the tests' ``meta.txt``. A test that passes in both must
end on the same cycle and write the same trace in both.

.. list-table:: Testbench parts
   :header-rows: 1

   * - Part
     - Does
   * - ``tb_host_mem`` (engine)
     - host memory with random latency, backpressure, error ranges, holding
       and freezing the port, watched ranges of stopped jobs, and a read latency
       of the test's own (``read_latency_min`` and ``read_latency_max`` in
       ``meta.txt``)
   * - ``tb_axil_driver`` (engine)
     - register accesses, one in the first cycle after each reset
   * - ``tb_write_checker`` (engine)
     - every write beat against ``expect_writes.txt`` and
       ``optional_writes.txt``
   * - ``tb_axi_sva``, ``tb_axil_sva`` (engine)
     - AXI4 and AXI4-Lite rules, nothing issued in reset, ``RREADY`` and
       ``BREADY`` high outside it
   * - ``tb_msk_entropy``
     - offers the model's words with random stalls (70% of cycles), a gap
       after each word and a limit on words per reset period, all set by the
       script; restarts its list at each reset; fails if ``entropy_ready`` is
       high in reset or a finished job's keying words were not taken
   * - ``tb_msk_port``
     - ID 0 on both channels, at most four descriptor reads and four
       completion writes in flight, share order (no AR of share 1 before
       share 0 has landed, no W beat of share 1 before every W beat of share
       0), no R or W beat of share 1 right after the beat of share 0 of the
       same coefficients, no cycle with ``WVALID`` low between the first and
       the last beat of a write burst (checked until the first abort of a
       reset period), no AR or AW to a range of ``quiet.txt`` first offered
       in a cycle after an error response to its failing range (an address
       offered in that cycle or before may still be taken), every listed
       failing range answered in error unless marked otherwise, write
       strobes (below), and each completion's cycle count (``PERF`` lines
       and groups of jobs that must take equal counts), and every beat of
       ``sums.txt``: each word of a share in [0, q), with share 1 the two
       words summing to the listed value mod q, and every listed beat written
   * - ``tb_msk_trace``
     - with ``+trace=FILE``, one line for every handshake of the manager
       port (without data), of the register port (with data), of the
       entropy port (without data), every reset edge and ``irq`` change, and
       the status, index and cycle count of every completion record

Each test's folder holds, besides the engine's files, ``entropy.txt`` (the
words of each reset period, how many its finished jobs used, and any limit
from its start), ``shares.txt`` (the share 0 and share 1 regions of every
transfer with shares = 2), ``quiet.txt`` (a failing range, a range kept
quiet once it has been answered in error, and flags, a line each: bit 0 asks
for zero strobes, bit 1 lets the failing range go unanswered), ``sums.txt`` (the stored beats whose masks are
left to timing, each with its modulus and, for two shares, the share sums of
its words) and ``figures.txt`` (the jobs of each figure,
and for a store-rate figure its address range and write beats). A cycle watchdog ends a test at
the model's cycle budget. The testbench registers above the engine's are
``0x10048`` (entropy gap: fixed cycles in [15:0], random extra in [31:16]),
``0x1004C`` (entropy limit in words since reset, all ones for none),
``0x10050`` (cycle group: job tag bits [23:0] in [31:8], group in [7:0]) and
``0x10054`` (read mark: writing 1 arms it for the address range last written
to the watch registers, and bit 31 reads 1 once an AR handshake in that range
has been seen) and ``0x10058`` (entropy offer: the percentage of free cycles
in which the source offers a word, 70 unless written). A script times a
register access from a job's first data read by polling the read mark and
then waiting.

The port checker's strobe rule follows *Host memory traffic* and *Errors*.
Every W beat shows ``WSTRB`` all ones or zero, and a beat with zero strobes
carries zero data. A beat of a burst to a range of ``quiet.txt`` that asks
for zero strobes must show zero strobes once it is first offered in a cycle
after the error response to its failing range. A beat offered in that cycle
or before keeps what it showed, so it must show all ones like every other
beat. Zero strobes elsewhere are allowed only once an abort has begun in the
reset period, counted from the start of the register write, because the
block may act on the abort before the write's response. The host memory model
writes no byte of a zero-strobe beat, and the write checker counts such a
beat without comparing it, so no expected buffer contents depend on it.

The share-separation rule for storage inside the block (no register, buffer
entry or RAM word holds share 1 of a coefficient right after share 0) cannot
be seen at the ports. The testbench checks it on the AXI data buses only. The
shadow tags on the DMA's landing and write buffers, and the checks that the
cross unit's input registers and the ``UNMASK`` operand register are zero
outside their modes, need the RTL's internal names and belong in bound
checkers (``dv/bind``), which this plan does not contain.

Tests
-----

``make msk-vectors`` writes the vectors, ``make msk-top`` runs every test in
both simulators and compares their traces, ``make msk-top-random`` runs the tests in
``MSK_RANDOM_INIT_TESTS`` from a random initial state of every flop, and
``make msk-perf`` computes the figures. Each target fails when the block's
file list (``rtl/msk.f``) is missing.

Six tests run a second time at LANES = 1, as ``<test>_lanes1``: ``msk_smoke``,
``msk_operations``, ``msk_random``, ``msk_public``, ``msk_q_max`` and
``msk_timing`` (``MSK_LANES1_CASES`` in ``dv/msk/msk_tb.mk``). The model
writes their vectors from the same case with one lane's mask streams.

.. list-table::
   :header-rows: 1

   * - Test
     - LANES
     - Covers
   * - ``msk_smoke``
     - 2
     - ``HLOAD`` shares 2, ``NTT``, ``HSTORE`` shares 2
   * - ``msk_smoke_l4``
     - 4
     - the smoke job and every instruction at N = 1,024
   * - ``msk_operations``
     - 2
     - every instruction, masked and public, N = 64 to 1,024
   * - ``msk_n64_l4``
     - 4
     - N = 64 at four lanes, interval 3
   * - ``msk_q_max``
     - 2
     - q = 2^31 - 1 with shares 0 and q - 1 in every combination, every
       pointwise instruction; transforms at the largest NTT prime
   * - ``msk_q3``
     - 2
     - q = 3 in every pointwise instruction
   * - ``msk_same_operands``
     - 2
     - ``PMUL a, a``, ``PADD`` and ``PSUB d, a, a``, in place too
   * - ``msk_public``
     - 2
     - shares = 1 loads and stores, ``UNMASK``, public meeting masked
   * - ``msk_desc_error``
     - 2
     - every ``DESC_ERROR`` kind, between good jobs sharing keys
   * - ``msk_illegal``
     - 2
     - every ``ILLEGAL`` kind at index 0 and after a ``REFRESH``, share 1
       address out of line, ignored bits
   * - ``msk_bus_error``
     - 2
     - SLVERR and DECERR on program, seed, data read (each share) and data
       write (each share)
   * - ``msk_bus_error_illegal``
     - 2
     - SLVERR or DECERR on a write burst of an ``HSTORE`` (either share) with
       an illegal instruction after it, and a read error with one after the
       ``HLOAD``. Each job ends ``BUS_ERROR`` with the failing instruction's
       index
   * - ``msk_bus_error_queued``
     - 2
     - ``HSTORE`` already issued behind an ``HLOAD`` whose first share-0
       beat comes back SLVERR after 120 cycles offers no burst after the
       error response, and the job ends ``BUS_ERROR`` with the load's index
   * - ``msk_bus_error_stop_share1``
     - 2
     - N = 1,024, an ``HLOAD`` failing in share 1 (burst 0, 3 or 7, answered
       20 to 160 cycles after its AR) with a later ``HLOAD`` or ``HSTORE``
       taken beside it, and instructions waiting for the load behind. No AR
       or AW of a later instruction is offered after the error response, the
       job ends ``BUS_ERROR`` with the load's index, and a job after it is
       exact
   * - ``msk_bus_error_stop_store``
     - 2
     - the same for an ``HSTORE`` failing in burst 0, 6 or 7 (answered 30 to
       320 cycles after its last beat) with a later load beside it or a
       later store waiting for a load
   * - ``msk_bus_error_stop_walk``
     - 2
     - N = 2,048, an ``HLOAD`` of one or two shares failing in share 0 (burst
       0, 4, 12 or 15, answered 8 to 100 cycles after its AR) with a second
       load whose reads issue as the first load's bursts are answered
   * - ``msk_bus_error_stop_program``
     - 2
     - a program whose second beat opens a 4 KiB page and is answered in
       error 20 to 600 cycles after its AR, while the two loads and the store
       of the first beat run. No burst of the job's instructions is offered
       after the error response, the job ends ``BUS_ERROR`` with index 0, and
       jobs after it are exact
   * - ``msk_bus_error_stop_exact``
     - 2
     - N = 1,024, q = 8,380,417, reads answered 12 cycles after their AR,
       entropy offered in every cycle: ``HLOAD`` s2 (buffer 2), ``HLOAD`` s0
       (buffer 0) and ``HSTORE`` s2 (buffer 1), with SLVERR on beat 0 or 15
       of the first read burst of share 1 of the load of s0, answered 29
       cycles after its AR (also 28 and 30). The store's AWs and beats
       offered after the error response fail the quiet range and strobe
       rules, and a job after it is exact
   * - ``msk_bus_error_stop_exact_load``
     - 2
     - the same with ``HLOAD`` s1 (buffer 1) in place of the store, and a
       store that waits for it
   * - ``msk_bus_error_stop_late``
     - 2
     - the shapes of the two tests above with the error in burst 3 or 7 of
       share 1, answered 30, 75, 120 or 160 cycles after its AR
   * - ``msk_bus_error_stop_last``
     - 2
     - the same shapes with DECERR on the first or last beat of the last
       burst of share 0, answered 12 to 200 cycles after its AR, so that
       the failing burst ends share 0 and nothing of a later instruction
       may follow it
   * - ``msk_bus_error_stop_strobes``
     - 2
     - W taken half the time, so that a later store's AWs run ahead of its
       beats: a load failing in share 0 or 1 (answered 100 to 400 cycles
       after its AR) with a later store on the bus, and a store failing in
       share 0 or 1 (answered 30 to 300 cycles after its last beat) with a
       later store on the bus and a later load walking. The later store's
       beats first offered after the error response carry no strobes and no
       data, and the failing store still writes every beat not in error
   * - ``msk_bus_error_stop_two``
     - 2
     - a store failing in burst 0 of share 0 and a later load failing in its
       first beat, the load's error coming back first in four cases and
       second in two. Nothing of the load or the instructions after it is
       offered after the store's error response, nothing after the load
       once its own error has come back, the store writes every beat not in
       error, and the job ends ``BUS_ERROR`` (the index is not compared)
   * - ``msk_bus_error_stop_rings``
     - 2
     - a job of ring 0 whose load fails beside a later store, with a job of
       ring 5 rung 0 to 150 cycles after the first job's first data read,
       so that its descriptor, program and seeds are read while the first
       job fails and drains. Neither takes masks. The second job runs to its
       end and is exact, and its bursts are not held by the first job's
       quiet ranges
   * - ``msk_bus_error_stop_abort``
     - 2
     - a load failing in share 1 (answered 40 cycles after its AR) between
       an earlier store and a later store whose write responses come 1,500
       cycles late, and ``ABORT`` 60 to 700 cycles after the failing AR,
       while the job drains. The job ends ``ABORTED``, no burst of it starts
       after the abort, nothing of the later store is offered after the
       error response, and the ring's next job is exact
   * - ``msk_bus_error_next_job``
     - 2
     - a job failing with SLVERR on its first data read, a long job of
       two-share loads at N = 4,096 (reads answered 120 cycles after their
       AR) that ends with two loads, and a transform job in the failing
       job's job slot rung 200 to 296 cycles after the AR of the long job's
       last read burst, so that its descriptor comes back around the long
       job's end. The transform job is exact, in both job slots
   * - ``msk_bus_error_next_job_seed``
     - 2
     - the same shape with the last job's seeds answered 600 to 12,000
       cycles after their AR and its first program beat answered SLVERR,
       after a failing or a good job, rung during the long job's last load
       or with the other two. It ends ``BUS_ERROR`` with index 0 and offers
       no burst of an instruction. A last round fails the second program
       beat instead, while the loads and the store of the first may issue
   * - ``msk_abort_bursts``
     - 2
     - abort with 16 bursts outstanding (reads held, writes held, mixed)
   * - ``msk_abort_key_wait``
     - 2
     - abort while waiting for keys, ``STATUS`` bits, a job queued behind a
       dry source after reset
   * - ``msk_abort_next_job``
     - 2
     - N = 512, a job aborted 0 to 350 cycles after its first data read (its
       loads and first store) and 600 to 1,000 cycles after (its last store,
       issuing and then waiting 400 cycles for its responses) with the
       ring's next job fetched behind it. One or three jobs end ``OK`` first,
       so the waiting job takes job slot 0 (the core numbers jobs 0 and 1 in
       turn from reset). Both end ``ABORTED`` and the ring goes ``IDLE``
   * - ``msk_abort_next_job_mirror``
     - 2
     - the same after none or two jobs, so the running job takes job slot 0
   * - ``msk_abort_desc_error``
     - 2
     - two invalid descriptors, ``ABORT`` 0 to 40 cycles after the doorbell,
       descriptor reads answered 8, 11 or 14 cycles after their AR. Each
       completes ``DESC_ERROR`` or is not counted
   * - ``msk_abort_shared_keys``
     - 2
     - interval 4, a started job aborted at three points between jobs that
       share keys (design review M4)
   * - ``msk_reset_mid_job``
     - 2
     - reset with bursts outstanding, an access in the first cycle after it,
       reset during a keying
   * - ``msk_reseed_slow``
     - 2
     - reseed before every job with a slow source, intervals 8 and 0
   * - ``msk_alt_moduli``
     - 2
     - alternating moduli at intervals 2, 3 and 4 (design review M3)
   * - ``msk_loads_all_n``
     - 2
     - masked loads and stores at every N from 64 to 4,096
   * - ``msk_loads_slow_memory``
     - 2
     - masked loads and stores at every N from 64 to 4,096, reads answered
       after 1 to 200 cycles at random, the other channels under the
       moderate profile, with the DMA's shadow tags bound
   * - ``msk_long_load_l4``
     - 4
     - two masked loads at N = 4,096 with the read data held until 16
       bursts are outstanding
   * - ``msk_entropy_stall``
     - 2
     - the source stops half way through the first keying with a job
       waiting, ``STATUS`` read 700 cycles into the stall, then stalls of
       200 to 600 cycles after every word over three keyings, and 500
       cycles after every word once two jobs have shared keys
   * - ``msk_store_backpressure``
     - 2
     - masked and public stores at N = 64, 1,024 and 4,096 with W ready
       half the time and late write responses, and a store whose write
       responses are held until 16 bursts are outstanding
   * - ``msk_dilithium``
     - 2
     - NTT of y, c * s1 with c public, y + c * s1, INTT at N = 256,
       q = 8,380,417
   * - ``msk_ring_errors``
     - 2
     - descriptor read and completion write errors, other rings and keys
       carry on
   * - ``msk_irq``
     - 2
     - completion interrupt, masking and W1C clearing
   * - ``msk_registers``
     - 2
     - ID, CONFIG, STATUS, RESEED_INTERVAL, ERROR, RELEASE, CONTEXT,
       CORE_STATE
   * - ``msk_timing``
     - 2
     - one program with three secrets and fresh keys each time, equal cycle
       counts
   * - ``msk_ct_a``, ``msk_ct_b``
     - 2
     - the constant-time pair below
   * - ``msk_random``, ``msk_random_l4``
     - 2, 4
     - random programs on random rings, host profiles, entropy gaps and
       intervals
   * - ``msk_rings_masked``
     - 2
     - masks left to timing: masked jobs of 2, 5 and 8 rings queued at once,
       signing and random programs each on a modulus of its own, reads
       answered after 0 to 60 cycles, host profiles 1 to 3, entropy gaps,
       intervals 0 to 3, the interrupt of each round
   * - ``msk_rings_masked_l4``
     - 4
     - the same with 3 and 6 rings, N up to 1,024
   * - ``msk_rings_abort``
     - 2
     - masks left to timing at interval 3: a long masked job of one ring
       aborted while another ring's jobs take masks, the aborted ring rung
       first or second, then both rings side by side again
   * - ``msk_rings_uncertain``
     - 2
     - masks left to timing: seed errors and program errors on the second
       beat after loads and products that may issue, alone and beside
       another ring, at intervals 1, 2 and 4, and masked jobs that may or
       may not be fetched before their ring is disabled
   * - ``msk_fig_ntt``, ``msk_fig_pair``, ``msk_fig_pmul``,
       ``msk_fig_store``
     - 2
     - the figures below

Masked loads and stores at every N are the bus-level part of design review
M1.

Constant-time pair
------------------

``msk_ct_a`` and ``msk_ct_b`` run one register script on one seed, so host
memory and the entropy source keep the same timing in both, and differ only in
the shares placed in host memory and in the entropy words. The script runs
four jobs on ring 0 at N = 256, 64, 1,024 and 128, each on its own modulus.
The first three run the every-instruction program of ``msk_operations``
(masked ``NTT`` and ``INTT``, ``PMUL``, ``PADD``, ``PSUB``, ``REFRESH``,
``UNMASK``, and masked and public ``HLOAD`` and ``HSTORE``), and the last a
random program. ``RESEED_INTERVAL`` is 2 for the first two jobs and 1 for
the others, so the keys drop after jobs 2, 3 and 4 and their keyings fall
inside the compared run. The completion interrupt is enabled and cleared after
each pair of jobs. In ``msk_ct_a`` the shares are uniform sharings of random
secrets, and in ``msk_ct_b`` both shares are drawn from 0, 1, q - 2 and q - 1.
The instruction set has no ``SCALE``, so none is run. Both tests are checked
against the model like every other test. The pair runs at ``LANES`` = 2 and
one host-memory profile only.

``make msk-ct-compare`` runs both in the simulator with ``+trace`` and
compares the two traces line by line. They must agree in every manager-port
handshake with its address and length, every entropy handshake, every
register-port handshake with its response, every ``irq`` edge and every
completion with its status and cycle count, each on the same cycle. Register
read data is left out. Before the traces, it checks from the vectors that the
two tests share their script, seed and share regions, and that their memory
images and every entropy word differ.

We checked that the comparison catches a leak that the model cannot see by
running it on three planted copies of the block. Each copy renames
``apy_msk_top`` and wraps it in a module of the same name, built in the build
folder and not kept. The first holds the first W beat of a write burst for
one cycle when bit 0 of its data is set. The second holds ``entropy_ready``
low for one cycle before every odd entropy word. The third passes R beats to
the block through a queue and holds the first beat of a burst there for one
cycle when bit 0 of its data is set, so the stall is seen at the ports only
through later handshakes. Both tests passed against the model in every copy,
and ``make msk-ct-compare`` failed on every copy. The first differences were a W
beat (trace line 884), the first entropy handshake (line 6) and an AR in the
third job (line 3,423), each on another cycle in the two tests. The faults sit at
the block's ports because the tests and the model are written without reading
the RTL of the lanes or the DMA.

Cover points
------------

The cover points of this plan are ``cover property`` statements of the
testbench. They are listed in ``dv/coverage/cover_points.txt`` after the RNS
pipeline's, so ``make coverage`` counts them from the Verilator runs of
``make msk-top`` and fails when one is never hit and not listed in
``dv/known_failures.txt``. They are seen at the ports: every
completion status, an AR and a W beat of share 1, a write beat without
strobes (a stopped job), 16 read and 16 write bursts in flight, a reset with
reads in flight, and on the entropy port a word taken, a word refused and two
words taken back to back. That every instruction runs at each ``LANES`` and
each keying rule is met follows from the test list and the model's log of
each test (``model_log.txt``), not from a cover point. Every figure is measured at the ports, with no internal signal. A
utilization figure comes from completion records. A test runs a job and the
same job with the measured instructions added, and the figure is their work
at full rate divided by the cycles they add. The store rate comes from the
simulator's trace of ``msk_fig_store``. It is the write beats of both shares
of the store (1,024 for N = 4,096) divided by the cycles from the first AW
handshake of the store to its last B handshake, with host memory answering
every burst at once. The specification sets no target for it.

.. list-table:: Figures
   :header-rows: 1

   * - Figure
     - Target
     - Work at full rate
     - Measured by
   * - masked forward NTT, N = 1,024, LANES = 2, lane utilization
     - 85%
     - 10 layers of 512 butterflies on 2 lanes, 2,560 cycles
     - ``make msk-perf``
   * - two masked NTTs interleaved, N = 256, LANES = 2
     - 85%
     - 2 by 8 layers of 128 butterflies on 2 lanes, 1,024 cycles
     - ``make msk-perf``
   * - masked PMUL, N = 1,024, LANES = 2, coefficients a lane a cycle
     - 85%
     - 512 cycles
     - ``make msk-perf``
   * - masked ``HSTORE``, N = 4,096, zero host latency, write beats a
       cycle
     - none
     - 1,024 beats, one a cycle at most
     - ``make msk-perf``
   * - one program's cycle count across secrets and entropy
     - identical
     - three jobs of ``msk_timing``
     - ``make msk-top``
   * - port handshakes, register answers, interrupt and completion cycles
       across secrets and entropy
     - identical
     - four jobs of ``msk_ct_a`` and ``msk_ct_b``
     - ``make msk-ct-compare``

Status
------

The model checks pass (28 of 28) and the vectors of every test build.

The 132 top-level runs of the last full ``make msk-top`` (60 tests at
LANES = 2 and 4, six of them again at LANES = 1) passed in the simulator and
in Verilator, with the checkers of every Mask unit and of the engine units it
reuses (sequencer, compute pipeline, scratchpads, twiddle store, target
ports, butterfly lanes, Montgomery multipliers) bound and the port checker's
quiet ranges and strobe rule on, and the two simulators agreed on the last
cycle and the trace of every one of them.

In ``msk_bus_error_next_job`` the order that the test aims at is not reached.
In every one of its 13 rounds the seed AR of the job after the long one came
3 to 64 cycles before its program AR, so the rounds never reach the order in
which that job's program read is issued before its seed read. The block reads
a job's seeds once its descriptor is in and its program only when it starts,
and the host port answers reads in order, so a program transfer cannot be
answered while an earlier seed read of the same job is outstanding either.

``msk_abort_bursts``, ``msk_long_load_l4`` and ``msk_reset_mid_job`` hold the
read data until 16 (or 12) read bursts are outstanding. They failed while a
masked load reserved its beats in a target port of 32 landing entries, which
allowed one or two bursts in flight, and pass since the target ports hold
sixteen bursts. Every cover point of the block is hit, among them
``cover_msk_reads_16`` and ``cover_msk_reset_with_reads``.

The synthesized netlist of LANES = 2 runs ``msk_smoke`` in the simulator
with the same testbench and model (``make gate-msk-test``), and a second run
starts the netlist from unknown state and checks that every valid, ready,
interrupt and AXI handshake output is known in reset and for 64 cycles
after (``make gate-msk-reset``). Both passed. They run outside CI, in
``make gate``.

``msk_rings_abort`` first failed in both simulators on the bound checkers of
the control unit and the core ("job offer dropped or changed"), in its
second round, when ring 4 was aborted while its fetched job waited behind
ring 1's running job. The block did what the architecture describes: the
head of the descriptor queue is offered to the core only while its ring is
not aborting, so the offer is withdrawn and the descriptor refused with
``ABORTED`` in fetch order. The checkers had asked every offer to hold until
taken. The control unit's checker now allows an offer to drop only when its
ring is aborting, and the core's checker only that an offer never changes
while it is offered. The test passes in both simulators.

The four ring tests check 2,112 to 3,456 beats each by range and share sum,
all of them written. In ``msk_rings_masked`` the jobs of the rings complete
interleaved (for example 3, 7, 3, 7 in the round of two rings). The
share-sum check was tried against three altered copies of the
``msk_rings_uncertain`` vectors in the simulator, one with a listed sum off
by one, one with a modulus of 3 for a share-0 store and one with a beat that
is never written. Each failed with the message that names its fault.

The first complete RTL failed all 28 tests. The faults found, each mended in
the RTL or the checker named, were: a gap in WVALID inside a data write burst
(W now starts a burst only with all its beats in the answer FIFO), an answer
lost when both target ports answered in one cycle and an answer FIFO that
could overflow (asks now count against free entries and wait for earlier
answers), a share-0 bus error cleared before it reached the load's notice (the
error sum now runs over both shares), an ABORT reaching the DMA four cycles
late so that a beat went out with strobes after it (found by running the
write-hold phases of ``msk_abort_bursts`` alone), and two faults of the
job-control checker (a refused descriptor's completion, and the reseed count
when ``RESEED_INTERVAL`` is lowered between jobs).

``msk_fig_ntt``, ``msk_fig_pair`` and ``msk_fig_pmul`` give 93.7%, 98.8%
and 95.5% against targets of 85%, and ``msk_timing`` finds equal cycle
counts (``make msk-perf``). In ``make msk-ct-compare`` the traces of
``msk_ct_a`` and ``msk_ct_b`` are identical over 11,140 lines, with 3,315
manager-port handshakes, 100 entropy words, 4 interrupt edges and 4
completions. Both tests also pass in the simulator and in Verilator with equal
traces (``make msk-top MSK_TESTS=msk_ct_a,msk_ct_b``), and they are among
the 50 runs above. ``msk_fig_store`` writes 1,024 beats in 1,286
cycles from the first AW to the last B, 0.796 beats a cycle, in bursts of
up to 16 beats (``make msk-perf``, no target). Before the DMA took 16-beat
write bursts it wrote 0.333 beats a cycle in bursts of four. Coverage of the block's RTL and
its cover points are counted with the other blocks' in ``make coverage``,
which in a clean-clone CI run hit every one of the 73 cover points of the
three blocks, the block's 14 among them.

To shake down the testbench and the vectors before the RTL, we ran them
against a throwaway behavioral stand-in of the block, written from the
interface specification and kept out of the project (one burst sequence at a
time, no overlap of instructions). All 28 tests passed in the simulator. In Verilator
``msk_n64_l4`` passed, while in ``msk_smoke`` and ``msk_abort_key_wait`` the
stand-in never fetched a descriptor, which we did not look into further. The stand-in's own Trivium and mask order
agreed with the model bit for bit. The runs found three faults of ours,
since fixed: the random test let two rings' masked jobs race, the model
compared the instruction index of ``ABORTED`` records, and two abort tests
could hold the port before the job had read its descriptor. These runs say
nothing about the RTL.
