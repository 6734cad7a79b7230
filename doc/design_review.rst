Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by a second reading of the plan
against the requirements. Each row below is a case that broke the plan, with
the fix that is now in the design and the test or run that covers it. A row
whose test is not yet written says so, and the same gap stands in the known
issues of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Job A (context 1) does KLOAD s0 and ends. Job B (context 2) on the
       same core runs only HSTORE s0 and receives A's key.
     - high
     - A written bit per slot, cleared when a job becomes current and set by
       any instruction that writes the slot. Reading a slot whose bit is clear
       stops the job with ILLEGAL before it issues.
     - ``dr1_stale_slot``, before and right after a reset
   * - KEYLOAD of 32 lines with read data interleaved across IDs joins the
       halves of two different lines, or two contexts.
     - high
     - The DMA assembles each line per burst and sends both flits together.
       A network input starts a two-flit packet only with both flits queued.
       The bank asserts that both flits carry one address and context.
     - ``dr2_keyload32`` and ``dr2_two_contexts`` under the host model's beat
       interleaving; assertions in the key bank's checker; the Murphi model of
       the network
   * - A twiddle table loaded for L = 10 is reused by a job with L = 12 at the
       same seed address and q, reading entries never loaded.
     - high
     - Twiddles are now computed on the fly from the job's own seeds, which
       are fetched for every job. No table is kept between jobs.
     - ``seed_reuse``, ``layers_alternate``
   * - BASEMUL pass two reads t before pass one has written it (N = 64,
       LANES = 8).
     - high
     - Pass two waits for pass one's writes as at a layer boundary.
     - ``dr4_basemul_n64_l4``, ``dr4_basemul_n64_l8``
   * - The unloaded key read takes 9 cycles once a FIFO at the bank's
       response input is counted.
     - high
     - Empty FIFOs are bypassed by their output register, the tag is compared
       in the macro access cycle and the zero mask is applied as data enters
       the bank's response register.
     - key read latency measured in ``make test`` (8 cycles)
   * - Ring 1's full completion queue pins ring 2's job in core 0's pending
       slot while core 1 idles.
     - high
     - A descriptor is fetched only while the ring's fetched but uncompleted
       jobs are fewer than its free completion entries.
     - ``dr6_full_queue``
   * - Aborting ring 1 cancels every command of core 0, including the seed
       fetch of ring 2's pending job.
     - high
     - Every DMA command carries its job's identifier, and abort cancels only
       that job's commands.
     - ``dr7_abort``
   * - The next job's table load sits ahead of the running job's HLOAD and
       program fetch in one DMA queue.
     - high
     - A separate lower-priority queue per core carries the pending job's
       seed fetch.
     - ``dr8_back_to_back``: promoted jobs on new moduli waited 0 cycles for
       their seeds (``make test``)
   * - A full twiddle table per modulus needs more read bandwidth than the
       host port has with eight cores.
     - high
     - Only two seed tables (16 beats) are read per job.
     - ``dr9_new_modulus``: 96.6% of cores busy, no promoted job waited for
       seeds (``make test``)
   * - A scratchpad writer blocked by the lanes stalls the AXI read channel.
     - medium
     - A read burst issues only when its destination has reserved room for
       all its beats in the core's landing buffer, and the mover writes each
       word as its bank frees, taking an issue cycle after 16 cycles.
     - ``dr10_load_during_ntt``: during the transform the port reads 0.825
       beats a cycle against 0.848 for the same loads alone, and no core's
       load falls below 0.109 beats a cycle (``make test``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A fetched job waits in the dispatcher while its ring is disabled and
       rebound, or its context released and reassigned.
     - high
     - Ring configuration writes are accepted only when the ring is disabled
       and every job fetched from it has completed. Release also checks jobs
       held in the dispatcher.
     - ``sr1_config_held``
   * - HLOAD of a buffer overtakes an earlier HSTORE to the same buffer,
       because AXI does not order reads behind writes.
     - high
     - The three host buffers are scoreboard resources like the slots. A
       write ends at its last B response and a read at its last data beat.
     - ``buffer_order``
   * - A twiddle buffer tag matches after the seeds in host memory changed.
     - high
     - No tag is kept. Seeds are fetched for every job.
     - ``seed_change``
   * - DMA commands labelled current or pending belong to the wrong job after
       promotion.
     - high
     - Each job carries a one-bit identifier per core, chosen at dispatch and
       unchanged by promotion, used in commands, tracking slots and aborts.
     - ``dr7_abort`` (its second part aborts a job promoted from pending)
   * - A key line that straddles a 4 KiB boundary is never assembled.
     - high
     - KEYLOAD and KEYSTORE need a 64-byte aligned host address, and stop
       the job with ILLEGAL otherwise.
     - ``key_misaligned``
   * - Twiddle expansion stalls a large job that follows a short one on
       another modulus.
     - high
     - Twiddles are computed just ahead of the lanes from double-buffered
       seed tables, with one multiplier per lane.
     - ``sr6_small_then_large``: none of the lanes' 1,029 idle cycles between
       the jobs is spent waiting for seeds (``make test``)

Pipelined control port
----------------------

The control port was changed to keep up to four descriptor reads and four
completion writes in flight, with tagged responses in command order. The
changed design was reviewed the same way before its RTL was written. The
review's questions on the DMA's buffers, abort and key loads found no fault
in the existing RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Every core holds two jobs, four reads are in flight and the buffer is
       empty. A read tag is freed at its last beat, a cycle before its
       descriptor shows in the buffer's count, so a new read is chosen and
       its descriptor later lands in a full buffer.
     - high
     - A read tag is freed in the cycle its descriptor is pushed or dropped,
       so every descriptor counts either as a read tag or as a buffered
       entry.
     - ``ctl_full_queue``, ``multicore_c8``; the dispatcher's checker
       asserts that read tags plus buffered entries never exceed four
   * - A read chosen for ring 0 is cancelled when ``ABORT`` arrives before it
       is presented, while an older read of ring 0 is dropped in the same
       cycle. F must fall by two, and the cancelled read's tag and buffer
       reservation are never returned, so fetch stops on every ring.
     - high
     - No cancel. A chosen read is always presented, and its response is
       pushed or dropped like any other. F then moves by at most one up and
       one down in a cycle.
     - ``ctl_abort``, ``ctl_disable``, ``ctl_bus_error``,
       ``ctl_read_error_burst``; the checker asserts F against ``SQ_HEAD``
       and the reads in flight per ring
   * - The fetch rule's example had ``SQ_TAIL`` = 6 with ``SIZE`` = 2 and
       ``SQ_HEAD`` = 1, which the host rule forbids.
     - low
     - The example uses ``SQ_TAIL`` = 5.
     - document only
   * - One failing completion write leaves ``CQ_TAIL`` below ``SQ_HEAD`` for
       good if the failure is not counted, so the ring never becomes idle,
       an abort never ends and its context can never be released.
     - low
     - Every write response increments ``CQ_TAIL``, then sets the completion
       bit or ``ERROR`` and the error bit.
     - ``ctl_bus_error``, ``ring_bus_error``, ``ctl_release``

RNS pipeline
------------

The plan of the RNS pipeline was reviewed in the same way, by a reviewer who
had only the requirements and the plan (with the engine's ring, error and
abort rules it refers to). The tests named here are top-level tests of the
RNS testbench, with outputs checked against the model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - BCONV jobs J0, J1 and J2 with tables A, B and C (N = 1,024, S = 4,
       T = 8). The tile ring holds all 16 units of J0, so J2's table is read
       into J0's slot while the lanes still have J0 work queued, and J0's
       last outputs use C's constants. A rotation of two tables hides it.
     - high
     - A table slot is freed only when its job's last block operation has
       left the lanes, and a table read waits for a free slot.
     - ``rns_r1_three_tables``, and ``rns_fig_bconv_stream`` (16 jobs, three
       tables), every output checked
   * - A 64-byte descriptor cannot locate KSIP's D digits, 2D key components
       and two outputs, eleven regions at D = 3.
     - high
     - Three operand groups of base, limb stride and polynomial stride, with
       digit j as polynomial j of group 0, key component c of digit j as
       polynomial 2j + c of group 1, and out0 and out1 as polynomials 0 and 1
       of group 2.
     - ``rns_r2_ksip_strides`` (D = 1, 3 and 16, strides above N words and
       unequal per group)
   * - BCONV, S = 4, MACS = 16: the reads of unit u + 16 land during unit
       u + 1's first-pass write-back. The lanes cannot wait, so landing first
       loses rows, or a buffer stalls the second pass to about 79%
       utilization.
     - high
     - The write-back has priority on the tile buffer's write port, and the
       DMA holds RREADY low in those cycles only, at most 4S a unit.
     - ``rns_r3_bconv_s1``, ``rns_r3_bconv_s4`` and ``rns_r3_bconv_s32``
       under read latencies of 10 to 60 cycles, outputs checked; the
       testbench's RREADY budget in every test; ``rns_fig_bconv`` for the
       utilization
   * - LINCOMB, N = 4,096, E = 8, sixteen bursts in flight: an abort drains
       and discards the reads, so their tiles are never marked landed, the
       queued block operations wait forever and the next ring's job hangs
       behind them. A read error does the same.
     - medium
     - Drained beats still mark their blocks landed, the stopped job's queued
       operations retire without writing, its output blocks are dropped
       without a write burst, and it ends once its last operation has
       retired and its issued writes are answered.
     - ``rns_r4_abort_bconv``, ``rns_r4_abort_ksip`` and
       ``rns_r4_abort_lincomb`` (an abort with 16 read bursts held, a read
       error, and an abort again), each followed by another ring's job
       checked in full
   * - KSIP, p = 3, D = 1, data and key word both 2^32 - 1: six masked
       subtractions cover t < 64p only, so the lane returns 0xFFFFFF42 where
       the formula gives 0.
     - medium
     - The result for any words is defined as the datapath computes it
       (Montgomery step, six masked subtractions, low 32 bits), which the
       model computes too, and 68-bit accumulators cover K <= 16 products of
       any two words.
     - ``rns_r5_full_range_keys`` against the model

Masked lane
-----------

The plan of Apiary-Mask was reviewed in the same way, by a reviewer who had
only the requirements and the plan (with the engine's plan for the units it
reuses) and worked ordinary operation, limits and errors, and the budgets and
security claims. The tests named here are top-level tests of the Mask
testbench, checked against the model, unless the row names a unit test, a
checker or a proof.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - HLOAD s0 with two shares, N = 256, LANES = 2: share 0 lands in
       entries 0 to 31 of the landing ring, and share 1, held back until
       share 0 has landed, finds the pointer wrapped, so entry k goes from
       x0[8k..8k+7] straight to x1[8k..8k+7]. The same happens at N = 8D
       for any shared ring of D beats and in the write buffer for HSTORE.
     - high
     - The rule is stated per storage element. Every shared-path entry is
       cleared to zero when it is consumed, share 1 of a load is requested
       only after share 0's last beat has landed and been consumed, and a
       store sends every beat of share 0 before share 1.
     - the shadow tags of the DMA's checker (share and beat of the R data
       register, of every entry of the write half's answer FIFO and of the W
       data register, which also fail on data left in a consumed entry) in
       every test;
       ``msk_loads_all_n`` (loads and stores of two shares at every N from
       64 to 4,096); the testbench's share-order check on the manager port
   * - PSUB s2, s0, s0: the refresh stage passes operands through while the
       cross unit runs alongside, so its input registers hold a0 and a1 and
       its first partial products a0 * a1. The UNMASK operand mux sees a0
       and a1 in every cycle.
     - high
     - The cross unit's inputs come straight from registers of their own that
       load only in PMUL and hold zero otherwise. The UNMASK operand enters
       through a register that is zero outside UNMASK, and b0 is zero in
       UNMASK.
     - assertions of the lane and cross-unit checkers that those registers
       are zero outside their modes; proof ``msk/lane`` task ``modes``;
       ``msk_same_operands`` (PMUL a, a and PADD and PSUB d, a, a)
   * - RESEED_INTERVAL = 2, job A on q = 3,329 then job B on
       q = 8,380,417: a reduction pipeline prefilled with A's modulus hands B
       masks below 3,329, which shows the top bits of c * s in one probe.
       The other way round a share leaves [0, q).
     - medium
     - Mask n of a stream is floor(x_n * q / 2^64) with the taking job's q.
       The mask unit reduces a keystream word only after it is taken, so no
       reduced mask waits across a job boundary.
     - ``msk_alt_moduli`` (alternating moduli at RESEED_INTERVAL above 1,
       every share checked bit for bit); the mask unit's test with changing
       moduli
   * - RESEED_INTERVAL = 2, job 1 (HLOAD s0, HLOAD s1, PMUL s2, s0, s1)
       aborted near its PMUL: the number of masks it took depends on when the
       second load landed, so job 2 continues the streams from a position
       the model cannot know.
     - low
     - A job that started and did not end OK drops the keys, and the next
       job waits for a new keying.
     - ``msk_abort_shared_keys`` (an aborted job between two jobs at
       RESEED_INTERVAL = 4, the later job checked bit for bit); the job
       control checker's keying-policy assertions
   * - The planned checks are at value level, so a cross unit fed with an
       unregistered b1 - r' passes them all while its glitch cone holds a0
       and a1 for PMUL d, a, a.
     - medium
     - The checks of the two rows above (shadow tags on shared storage,
       registers zero outside their modes), and the cross unit's structure
       stated in the architecture: every input a register of its own, loaded
       only in PMUL.
     - the checkers and proof of the rows above; the structure is described
       in the *Apiary-Mask architecture*
   * - HLOAD of 4,096 coefficients with two shares: every read burst
       reserves its 16 beats and any notice in its share's target port before
       its AR issues, and a port of 32 landing entries admits two bursts, so
       a load never has the sixteen bursts in flight that an abort or reset
       must meet. A landing store in the DMA would hold both shares.
     - medium
     - Each target port of the block gets 272 landing entries (sixteen bursts
       of 16 beats and a notice each), a parameter of the engine's port whose
       default keeps the engine unchanged, and the DMA's credit counters are
       widened to match. R is still always taken, share 1 of a load still
       waits until share 0 has been consumed, and each port carries one
       share, so its entries need no clearing.
     - ``msk_abort_bursts`` (an abort with 16 read bursts outstanding) and
       ``msk_reset_mid_job`` (a reset with 12); the DMA checker's tags of
       every beat and ask taken by a target port
   * - HSTORE of 4,096 coefficients with two shares: data write bursts of
       four beats each wait for all their answers from the target port, so a
       store moves about a third of a beat a cycle.
     - low
     - Write bursts of up to 16 beats, asked for before their AW, an answer
       FIFO of two bursts whose entries are cleared as they are popped, and
       the port's response credit returned when an answer arrives. A burst's
       AW issues once all its beats are in the FIFO, so W follows without a
       gap, and share 1 is asked for only after every answer of share 0.
     - ``msk_loads_all_n`` (stores of two shares at every N); the DMA
       checker's shadow tags of the answer FIFO and W register and its
       assertion of no W gap inside a burst

Bus-error stop of the Mask DMA
------------------------------

The Mask DMA was changed so that a bus error cuts every later command of its
job in both halves, with the commands ordered per job by their tag index. The
plan of that change was reviewed the same way, by a reviewer who had only the
requirements, the plan and the interface specifications. The reviewer also
worked two errors of one job in one cycle and in either order, an error on a
seed read, on the last beat of share 0 and while share 1 waits at the head,
index reuse, the other job, reset and the landing credit of a bare notice,
and found them sound.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - Job X ends ``BUS_ERROR`` and keeps its ``job_id`` flagged until the
       next seed read of that ``job_id``. That seed read is served only
       where no read command waits, so the next job W of that ``job_id`` can
       have its program fetch at the head first, and it would be dropped as
       a command of X. A failing job's own late seed read could also clear
       its flag while it drains.
     - high
     - The flag keeps the generation bit of the failed job's tags and holds
       only for commands of that generation. It clears when a command or
       seed read of another generation is taken.
     - ``msk_bus_error_next_job`` and ``msk_bus_error_next_job_seed``. At the
       ports the seed read was always served first, by 3 to 64 cycles, so
       neither test reached the race before the change. The DMA checker's
       model of the flag.
   * - A cut burst is cancelled once W holds no beat, but an issued burst of
       the failing store can still sit in the AW register with AWREADY low
       and its answers in the FIFO. The cancel would pop those answers, and
       the issued burst would send a cut command's data.
     - high
     - A burst is cancelled only once the W order is empty as well, and a
       burst joins the W order as its AW register loads. The RTL had this
       condition, and the plan now states it.
     - the DMA unit testbench (asked bursts waiting behind a store with slow
       B responses), the DMA checker's shadow tags of the answer FIFO and W
       register, and the ``msk/dma_share`` tasks ``asks`` and ``w_order``
   * - A cancelled burst gets no B, so a job count that falls only on B
       would never reach zero. Four one-beat-burst stores cancelled together
       would each owe a notice.
     - medium
     - The job's burst count falls as a burst is cancelled. One owed notice
       is kept at a time: a cancel of another burst that carries a notice
       waits until the owed one has been sent.
     - the DMA unit testbench (asked bursts waiting, abort with a notice
       owed) and the DMA checker's work counts
   * - With two failing commands the completion index depends on when the
       responses return, and a later store's notice still queued would keep
       its error although the store is cut.
     - medium
     - The interface specifications now say that the index names one of the
       failing instructions. A cut command's notice loses its error as it
       enters the DMA's output register.
     - ``msk_bus_error_stop_two``, which checks the status and leaves the
       index open as the specification does, and the DMA unit testbench
       (newer error first)
   * - An AR or W beat offered before the error response must stay on the
       bus until it is taken, which "no later instruction issues after the
       error response" does not allow.
     - medium
     - The interface specifications now say that an address offered in the
       response's cycle stays offered, and that zero strobes apply to the
       beats first offered after that cycle (in the engine's, from the
       second cycle after it).
     - the port checker's quiet ranges and strobe rule, and the DMA checker
   * - A dropped load's notice comes through share 0's port, which the plan
       reserved for other notices.
     - low
     - The core passes the notices of both ports to the sequencer, and the
       plan now says so.
     - ``msk_bus_error_queued``
   * - The plan did not say whether a cut burst of a job under abort follows
       the abort rule (asked bursts issue) or the cut, nor the flag's value
       after reset.
     - low
     - A cut burst is cancelled under abort too, and the flag is clear after
       reset. The plan now says both.
     - the DMA unit testbench (abort at several points of the cut)
