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
     - top-level tests ``slot_written_tenants`` and ``slot_written_after_reset``
   * - KEYLOAD of 32 lines with read data interleaved across IDs joins the
       halves of two different lines, or two contexts.
     - high
     - The DMA assembles each line per burst and sends both flits together.
       A network input starts a two-flit packet only with both flits queued.
       The bank asserts that both flits carry one address and context.
     - top-level test ``keyload_interleaved`` under the host model's beat
       interleaving; assertions in the key bank's checker
   * - A twiddle table loaded for L = 10 is reused by a job with L = 12 at the
       same seed address and q, reading entries never loaded.
     - high
     - Twiddles are now computed on the fly from the job's own seeds, which
       are fetched for every job. No table is kept between jobs.
     - not yet written (alternating layer counts on one core)
   * - BASEMUL pass two reads t before pass one has written it (N = 64,
       LANES = 8).
     - high
     - Pass two waits for pass one's writes as at a layer boundary.
     - not yet written (BASEMUL at N = 64 with LANES 8 and 4)
   * - The unloaded key read takes 9 cycles once a FIFO at the bank's
       response input is counted.
     - high
     - Empty FIFOs are bypassed by their output register, the tag is compared
       in the macro access cycle and the zero mask is applied as data enters
       the bank's response register.
     - key read latency measured in ``make test``
   * - Ring 1's full completion queue pins ring 2's job in core 0's pending
       slot while core 1 idles.
     - high
     - A descriptor is fetched only while the ring's fetched but uncompleted
       jobs are fewer than its free completion entries.
     - not yet written (one ring's host never consumes completions)
   * - Aborting ring 1 cancels every command of core 0, including the seed
       fetch of ring 2's pending job.
     - high
     - Every DMA command carries its job's identifier, and abort cancels only
       that job's commands.
     - not yet written (abort of one ring with another ring's job pending)
   * - The next job's table load sits ahead of the running job's HLOAD and
       program fetch in one DMA queue.
     - high
     - A separate lower-priority queue per core carries the pending job's
       seed fetch.
     - not yet written (back-to-back jobs, first transform start measured)
   * - A full twiddle table per modulus needs more read bandwidth than the
       host port has with eight cores.
     - high
     - Only two seed tables (16 beats) are read per job.
     - not yet written (eight cores with a new modulus per job)
   * - A scratchpad writer blocked by the lanes stalls the AXI read channel.
     - medium
     - A read burst issues only when its destination has reserved room for
       all its beats in the core's landing buffer, and the mover writes each
       word as its bank frees, taking an issue cycle after 16 cycles.
     - not yet written (loads during a transform while other cores load)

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
     - not yet written (configuration write and release with a job held)
   * - HLOAD of a buffer overtakes an earlier HSTORE to the same buffer,
       because AXI does not order reads behind writes.
     - high
     - The three host buffers are scoreboard resources like the slots. A
       write ends at its last B response and a read at its last data beat.
     - not yet written (HSTORE then HLOAD of one buffer under write
       response delay)
   * - A twiddle buffer tag matches after the seeds in host memory changed.
     - high
     - No tag is kept. Seeds are fetched for every job.
     - not yet written (same seed address and q, new seeds)
   * - DMA commands labelled current or pending belong to the wrong job after
       promotion.
     - high
     - Each job carries a one-bit identifier per core, chosen at dispatch and
       unchanged by promotion, used in commands, tracking slots and aborts.
     - not yet written (abort after promotion)
   * - A key line that straddles a 4 KiB boundary is never assembled.
     - high
     - KEYLOAD and KEYSTORE need a 64-byte aligned host address, and stop
       the job with ILLEGAL otherwise.
     - top-level test ``illegal_instructions`` (misaligned KEYLOAD)
   * - Twiddle expansion stalls a large job that follows a short one on
       another modulus.
     - high
     - Twiddles are computed just ahead of the lanes from double-buffered
       seed tables, with one multiplier per lane.
     - not yet written (N = 64 job then N = 4,096 job on a new modulus)
