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
