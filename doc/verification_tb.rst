Top-level testbench
===================

The top-level testbench (``tb_top``) drives ``apy_top`` through its two ports
and checks what the block writes to host memory against the reference model.
Everything it expects comes from the model's vectors and from the interface
specification, so a test can only pass when the block and the model agree at
the ports. It looks inside the block in two places only: it counts the cycles
in which a key fault and a DMA fault meet at a sequencer (see *Meeting
faults*), and in runs from a random initial state it pulses the outputs of the
reset synchronizer (see *Random initial state*).

One test is one folder of vectors written by the model, given with
``+vectors=DIR``. The folder's name is the test's name. The testbench loads the
host memory image, the error ranges and the expected writes, then plays the
register script line by line while its host memory answers the block's bursts.
At the end it waits 200 cycles for late traffic and checks that every expected
write was seen.

Components
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``tb_top``
     - clock, reset, the block, the register script, the cycle watchdog and the
       summary
   * - ``tb_axil_driver``
     - AXI4-Lite manager, one write and one read at a time, with random delays
       on every valid and ready it drives, and a check of every response
   * - ``tb_host_mem``
     - AXI4 host memory, sparse, with random latency, backpressure, reordering
       and error ranges
   * - ``tb_write_checker``
     - compares every write beat with the model's expected and optional writes
   * - ``tb_quiet_checker``
     - fails a burst of a later instruction issued after a job's failing
       transfer was answered in error
   * - ``tb_axi_sva``
     - concurrent assertions on the AXI4 manager port
   * - ``tb_axil_sva``
     - concurrent assertions on the AXI4-Lite port and ``irq``
   * - ``tb_pkg``
     - failure record, counters, random source and file parsing

Host memory
-----------

Memory is kept per 32-byte beat. Unlisted beats read as zero. Writes land under
``WSTRB`` and later reads see them. Every read burst gets its own random latency
from its AR, and once several bursts are ready the R channel picks one at random
for each beat, so read data of different IDs interleaves beat by beat. This is
the traffic that splits key lines if the DMA assembles them wrongly. A write
burst gets its response a random time after its last beat, and ready responses
are returned in random order. Only the oldest burst of an ID may answer, so
the responses of one ID keep their request order as AXI requires. The engine
gives every burst in flight its own ID, so this never holds its traffic back. AWREADY, WREADY and ARREADY are random, and RVALID
and BVALID have random gaps.

A beat whose 32 bytes touch a range of ``errors.txt`` answers with that range's
response (2 for SLVERR, 3 for DECERR). A read beat in error returns the pattern
0xDEADBEEF in every word. A write beat in error is not stored, and the burst's
response is the error. Reset drops every outstanding transaction but keeps the
memory contents, as host memory would when its interconnect is reset with the
block.

The traffic profile is chosen from the seed (``seed mod 4``), with
``+mem_profile=N``, or by the test through the ``TB_PROFILE`` register.

.. list-table::
   :header-rows: 1

   * - Profile
     - Ready rate (AW, W, AR)
     - Gaps (R, B)
     - Latency in cycles
   * - 0
     - always
     - none
     - 1 to 4
   * - 1
     - 70 to 75%
     - 20%
     - 2 to 40, 2% of bursts slower
   * - 2
     - 40 to 50%
     - 40 to 50%
     - 10 to 120, 5% of bursts slower
   * - 3
     - 90%, with stalls of 10 to 80 cycles
     - 10%
     - 1 to 60, 5% of bursts slower

A slower burst takes up to four times the profile's longest latency plus 100
cycles.

Profile 4 gathers. Its ready signals are always high, but read data and write
responses wait until sixteen bursts are outstanding, or until no burst has
been issued for 64 cycles. The bursts outstanding at that point are then
answered together, write responses in reverse or random order (drawn per
round) and read beats interleaved at random across all of them, while bursts
issued meanwhile wait for the next round. No seed picks it, only the
register.

A test can park the write responses of one ring's completion records.
A parked response is not answered until the script lets it go with
``TB_UNPARK``, which names the ring and the entry, and the oldest parked
response at that entry then returns on the next free B cycle. Clearing
the ring's bit in ``TB_PARK`` lets every parked response of the ring go.
This is how a host consumes an entry before its write has been answered.

A test can also give address ranges a fixed latency. A read burst that
touches a delay range gets its data exactly that many cycles after its AR,
and a write burst its response exactly that many cycles after its last
beat, instead of the profile's random latency. The first range that a
burst touches counts, and a write of ``TB_DELAY`` without bit 31 removes
every range. In profile 0 this sets the time of a job's DMA notices to the
cycle.

A test can also hold the port. From a write to ``TB_HOLD``, the first read
bursts and write bursts outstanding, as many of each as the register asks
for, get no data or response, and optionally no burst of one kind gets any.
Once the bursts outstanding reach the requested total, the port freezes:
nothing is answered and AWREADY, WREADY and ARREADY stay low, so the count
cannot change. The testbench logs the count and the IDs when the port
freezes and after every register write made while it is frozen. A write to
``TB_RELEASE`` lets everything go, each held burst becoming due within the
given number of cycles. This is how a test places an abort or a reset at
sixteen bursts outstanding.

Write checking
--------------

The checker follows AW and W on its own, so it does not trust the memory model
for addresses. It keeps one queue of expected beats per address, in the model's
order. Each write beat is compared with the head of its address's queue, on the
bits that are both in the model's mask and under ``WSTRB``, and the head is then
removed. A beat with no expectation left at its address fails the test, and so
does any expectation still queued at the end. A beat with ``WSTRB`` all zero
writes nothing and is not compared. The block sends such beats only for the
bursts of an aborted job.

A job that an abort or a reset cuts short may have written any part of its
stores. The model lists those beats in ``optional_writes.txt``, in the same
format. A beat that matches no expected write must match one of them under
its mask and strobes, and each is used at most once. Optional beats left over
at the end are not an error. The summary gives how many were written.

A stored beat whose data the specification leaves open (an arithmetic result
of operands at or above q, for example) is listed with an all-zero mask. Its
address, its place in the burst and the count of beats are still checked, and
the model refuses a test that later reads such a beat back.

Beats that land in a completion queue (taken from the ring registers that the
script writes) are decoded and printed, which gives the completion count in the
summary.

Abort checks
------------

The test names the host ranges of the job it aborts (program, seeds and
buffers) and, once the abort has had time to take effect, arms the ring.
From then on the host memory fails the test when a read or write burst
touching those ranges is issued, when a write beat with strobes lands in
them, or when the completion of that ring is issued while a burst touching
them is outstanding. Only the beat, AW or AR that was already valid when the
abort was written is exempt, because AXI keeps a presented transfer
stable.

Bus error checks
----------------

Once a transfer of a job is answered with SLVERR or DECERR, the job must
issue nothing more. A test that knows the error response comes back before
any later instruction of the job can issue (because those instructions wait
behind a long KLOAD, say) lists the host ranges of those instructions in
``quiet.txt``, each with the range of the failing transfer. Each line holds
four hex addresses: the failing transfer's first and last byte, then the
later range's first and last byte. ``tb_quiet_checker`` maps every R and B
response to its burst by ID. From the cycle after an error response to a
burst touching a failing range, an AR or AW touching one of its later
ranges fails the test, unless its address was already offered in or before
the cycle of that response. A listed transfer that never gets an error
response also fails the test, because the check then never ran.

Protocol checks
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Checked
   * - manager
     - AWVALID, WVALID and ARVALID held until ready with a stable payload
   * - manager
     - ``AxSIZE`` = 5, INCR, at most 16 beats, ``AxCACHE`` = 0b0011,
       ``AxPROT`` = 0, 32-byte aligned, inside one 4 KiB page
   * - manager
     - WLAST on beat AWLEN (also when write data runs ahead of its AW),
       ``WSTRB`` all ones or all zeros, no gap inside a write burst
   * - manager
     - no ID reused while a read or write with that ID is in flight, which
       also bounds the bursts in flight to 16
   * - manager
     - nothing valid and RREADY and BREADY low in reset, RREADY and BREADY high
       outside it, no unknown control value
   * - register port
     - ready, valid and ``irq`` low in reset, BVALID and RVALID held until
       ready with a stable payload, responses only to requests, OKAY only
   * - register port
     - an access presented on the first edge that AXI allows after ``rst_n``
       rises is accepted on the edge after the block leaves reset

The testbench models the block's two-stage reset synchronizer to know when the
block is in reset. ``rst_n`` is asserted before the first clock edge, and the
``X`` command of the script asserts it for one to six cycles. The memory model
and the checkers are reset by ``rst_n`` itself. The reset and unknown-value
checks start at the first clock edge.

Random initial state
--------------------

``make top-random``, ``make rns-top-random`` and ``make msk-top-random`` start
every flop of the block at a random value and pass ``+tb_random_start`` to the
testbench. The last stage of the reset synchronizer holds one copy of the reset
for each unit and core. A copy that starts at 0 makes no falling edge when
``rst_n`` asserts, so the simulator would leave its unit's flops at their random
values until the first clock edge, where the block's checkers sample them and
fail. In silicon the clear is level-sensitive and holds the unit for as long as
its copy is low.

To model this, the testbench forces every copy high for one time unit after
``rst_n`` asserts and then releases it. Each copy falls back to 0 and clears
its unit, while the rest of the start state stays random and every check runs
from the first clock edge.

Meeting faults
--------------

The testbench counts the cycles in which, at one core's sequencer, a key
port completion with a faulting line and a DMA notice with a bus error or a
faulting line of the same job are both valid (``key_seq_done`` and
``mover_seq_notice``, reached by hierarchical reference). ``TB_MEET`` reads
the count since its last write, so a test can require that two faults it
timed to meet really did, and fails once a later change moves them apart.

Register script
---------------

The driver waits a random number of cycles before each valid, up to a limit of
0 to 4 that the seed picks (up to 12 in one access out of ten). It drives AW
and W with separate delays and holds BREADY or
RREADY low for up to 6 cycles in three accesses out of ten. A poll (``P``)
reads until the masked value matches and fails once its cycle budget is spent.
``I`` waits for ``irq``. ``M`` polls a 32-bit word of host memory, as host
software reads its completion queue, until the masked value matches, and
fails once its cycle budget is spent. Any line the testbench does not understand fails the
test, and so does a missing vector file or a ``meta.txt`` whose ``cores`` and
``lanes`` differ from the build.

Addresses from 0x10000 up are testbench registers, reached by the same
``W``, ``R`` and ``P`` commands. They never reach the block, and a write
takes no cycle.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Meaning
   * - 0x10000
     - ``TB_PROFILE``
     - write: host memory traffic profile from now on (0 to 4)
   * - 0x10004
     - ``TB_HOLD``
     - write: [7:0] bursts outstanding at which the port freezes (1 to 16),
       [15:8] read bursts held, [23:16] write bursts held, [24] hold all
       read data, [25] hold all write responses
   * - 0x10008
     - ``TB_PORT``
     - read: [0] frozen, [1] holding, [15:8] read bursts outstanding,
       [23:16] write bursts outstanding
   * - 0x1000C
     - ``TB_PAIR_ADDRESS``
     - write: [31] armed, [11:0] register that the next block write reads in
       the same cycle
   * - 0x10010
     - ``TB_PAIR_DATA``
     - read: the value that paired read returned
   * - 0x10014
     - ``TB_RELEASE``
     - write: release the port, held bursts due within [15:0] cycles
   * - 0x10020 to 0x1002C
     - ``TB_WATCH_LOW``, ``TB_WATCH_HIGH``
     - write: first and last byte of a range for ``TB_WATCH_ADD`` or
       ``TB_DELAY``, low and high words
   * - 0x10030
     - ``TB_WATCH_ADD``
     - write: add the range to ring [2:0]'s job
   * - 0x10034
     - ``TB_WATCH_ARM``
     - write: [8] set, arm the abort checks of ring [2:0]
   * - 0x10038
     - ``TB_PARK``
     - write: [8] park the completion write responses of ring [2:0], or
       let them all go when clear
   * - 0x1003C
     - ``TB_UNPARK``
     - write: let the oldest parked response of ring [2:0], entry [27:16]
       go
   * - 0x10040
     - ``TB_DELAY``
     - write: [31] add the range in ``TB_WATCH_LOW`` and ``TB_WATCH_HIGH``
       with a latency of [15:0] cycles, or remove every range when clear
   * - 0x10044
     - ``TB_MEET``
     - read: [31] a key fault and a DMA fault met, [15:0] cycles in which
       they met, both since the last write; write: start counting again

A paired read starts together with the write, and both count as the first
access after a reset when they follow ``X``, so a test can place a write and
a read in the first cycle out of reset. A reset clears the hold, the pair, the
watched ranges, the parked rings and the delay ranges.

Running
-------

The build macros ``APY_CORES`` and ``APY_LANES`` set the block's parameters
(1 and 2 when not given). The file list ``dv/tb/tb.f`` goes after the RTL's
list, with the repository root as the working folder.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+vectors=DIR``
     - the test's vector folder (required)
   * - ``+seed=N``
     - seed of every random choice of the testbench (1 when not given)
   * - ``+mem_profile=N``
     - traffic profile of the host memory, instead of the seed's
   * - ``+tb_verbose``
     - log every register access and checked write
   * - ``+tb_keep_going``
     - keep running after a failure, for debugging; the test still fails

The random source is the testbench's own, so a seed gives the same traffic in
the simulator and in Verilator. The last line of a run is ``TEST name PASS`` or
``TEST name FAIL reason``, after a line with the cycle count, the writes
checked, the completions seen, the read beats (and how many of them followed a
beat of another burst that had not finished) and the error beats. A failure
also ends the run through ``$fatal``, so the exit status is nonzero. The first
failure is the one reported, and the run stops 20 cycles after it.

The directed case ``dv/tests/cases/tb_smoke`` needs no model. It reads ``ID``
and ``CONFIG``, waits for the reset sweep, enables and disables a ring, checks
a refused configuration write and a refused enable, and resets the block with
an access in its first cycle out of reset.

Limits
------

The testbench checks writes, register reads and the port protocols. It does not
check the order or the addresses of reads, so a block that reads the wrong
buffer shows up only through the data it writes. It does not model an
interconnect that splits or merges bursts. Write data is accepted ahead of its
AW, as AXI allows, and held until the AW arrives. Host software in the script
cannot write memory while a test runs, so the memory image changes only through
the block's own writes. Which beats of an aborted job are written is checked
only against the model's optional writes and the abort checks above, so the
abort's own latency is not measured, and the tests give it a few hundred
cycles with the port frozen before they arm the checks.

The RNS pipeline
----------------

The same testbench drives ``apy_rns_top`` when the build macro
``APY_RNS_MACS`` gives its ``MACS`` (8, 16 or 32). The two tops have the same
ports, so the register driver, the host memory, the write checker, the
handshake trace and both protocol checkers are shared. The file list is
``dv/rns_tb/tb.f`` after ``rtl/rns.f``. ``meta.txt`` must then name ``macs``
and no ``cores`` or ``lanes``, and a build of another ``MACS`` refuses the
vectors. A ring is enabled without a context. When ``meta.txt`` gives
``read_latency_min`` and ``read_latency_max``, every read burst of the test
shows its first beat that many cycles after its AR (drawn per burst between
the two), in place of the profile's latency.

The RNS block uses ID 0 on both channels and holds RREADY low while it writes
back into its tile buffer, so the engine's checks of unique IDs and of RREADY
are left out (parameters of ``tb_axi_sva``), and ``tb_rns_port`` checks the
block's own rules instead.

.. list-table:: Rules of ``tb_rns_port``
   :header-rows: 1

   * - Rule
     - How it is seen at the port
   * - ID 0 on AR and AW
     - ``ARID`` and ``AWID`` while valid
   * - burst lengths
     - two beats for a read in a submission queue, one beat for a write in a
       completion queue, eight beats for every other write
   * - table bursts
     - a read inside the table of a fetched descriptor whose table has not
       been read in full is a table burst: one to eight 32-byte rows, all
       inside the table
   * - data reads
     - every other read is one tile: eight beats from a 256-byte boundary
   * - at most 16 read and 16 write bursts outstanding
     - AR to the last R beat, AW to B
   * - at most four descriptor reads and four completion writes outstanding
     - the same, for bursts in the queues
   * - RREADY low at most 4S cycles per BCONV unit
     - cycles out of reset with RREADY low, never more than four for every
       source tile of a BCONV job that has landed (its last R beat taken),
       and 4S for every unit of a BCONV job once that job has stopped
   * - ``WSTRB`` zero only in bursts of a stopped job
     - a beat without strobes only at the next beat that a job listed in
       ``stops.txt`` may write, and only after that job has stopped; never in
       a completion record, and a beat with strobes never follows one without
       in the same burst
   * - a stopped job writes a prefix of its writes
     - the beats of a job in ``stops.txt`` come in its write order, none
       skipped, and none with strobes after one without
   * - responses only to bursts in flight, W only after its AW
     - counts of the bursts outstanding

RREADY and BREADY low in reset, BREADY high outside it, no valid in reset and
no unknown control value remain the shared checker's. The 4 KiB rule is its
page check, and the register port's reset rules are those of ``tb_axil_sva``.

``tb_rns_port`` also prints the figures. A measurement window runs from the
first R beat that is not part of a descriptor read to the last B response of
a data write, and is printed at each reset and at the end as a ``PERF
rns_window`` line with the span, the cycles in it in which ``mac_lanes_busy``
was high (the one probe inside the block, reached by hierarchical name) and
the cycles with an R handshake. Each descriptor read gives a ``PERF rns_job``
line with its operation and sizes. ``dv/rns_perf_report.py`` takes the
figure tests' simulator logs and writes the results table. It fails a figure
whose test did not pass, ran other jobs than its workload or has no single
window, as well as one that misses its target. Given the two traces of the
constant-time pair, it also compares them line by line, the completion
records' cycle counts included.

The table and source ranges come from the descriptor beats as they are read,
so the checker needs no file for them. A descriptor that the block must refuse
(operation, sizes or table address out of range) gets no table range. Address
ranges wrap at 2^64 as the specification's address arithmetic does.

A job in ``stops.txt`` (see *Reference model, RNS vectors*) has stopped once an
``ABORT`` of its ring has been written on the register port, or once an error
response has come for one of its error tiles, and a job cut by reset never
stops, so its beats either carry strobes or do not come. A reset ends every
listed job that has begun to write, because the block forgets it. A stopped
BCONV job may still write back the units whose reads it drained, so its whole
RREADY budget of 4S per unit is granted when it stops (an abort of its ring,
or an error response inside its source or output limbs).

Limits of the RNS checks: which unit a cycle with RREADY low belongs to is not
seen at the port, so the budget is checked cumulatively over the source tiles
that have landed. A hold of 5S cycles for one unit after a unit that held for
3S passes. At three cycles a tile in place of four, ``rns_fig_bconv`` fails in
its first unit, so the bound is tight there. Data reads are only checked as whole tiles, not matched to
the tiles of their job, and the order of a job's table bursts against its data
reads is not checked. The write checker matches the data of every beat.
