Apiary-NTT architecture
=======================

Apiary-NTT takes jobs from rings in host memory and runs each one on a core.
A job is a short program of transforms, pointwise operations and data moves
over three polynomial slots in the core's scratchpad, the host's buffers and
a shared key memory. The default build has eight cores of four butterfly
lanes. Everything runs on one clock with a 400 MHz target, and every unit
named below is one or a few ``apy_`` modules under ``rtl/``.

::

             AXI4-Lite                                AXI4 256-bit manager
                 |                                             |
        +--------v---------+   descriptors, completions  +-----v-----+
        | apy_host_regs    |<--------------------------->|  apy_dma  |
        | apy_dispatch     |        control port         | 16 bursts |
        +--+------------+--+                             +--+----+---+
   jobs,   |            | irq                 commands,     |    |
   abort   |                                  landing credits    |
        +--v--------------------------------------------------------v--+
        |        apy_noc: request plane and response plane             |
        +--+-----------+-----------+-------------+-----------------+----+
           |           |           |             |                 |
       +---v---+   +---v---+   +---v---+   +-----v-----+     +-----v-----+
       | core0 |   | core1 |...| coreN |   | key bank0 | ... | key bank15|
       +-------+   +-------+   +-------+   +-----------+     +-----------+

   apy_core: apy_seq -> apy_exec (apy_agen, apy_lane x LANES) <-> apy_spad
             apy_twiddle, apy_mover (target port), apy_keyport (initiator)

What is visible at the ports and registers is specified in the interface
specification. This document explains how the inside works.

A job from start to end
-----------------------

The host writes descriptors into a ring and bumps ``SQ_TAIL``. The dispatcher
serves rings round-robin and reads a descriptor through the DMA's control
port as soon as the ring's fetched but unfinished jobs, counting reads still
in flight, are fewer than its free completion entries, so a completion entry
is always waiting for every job it holds. It checks the descriptor, stamps it
with the ring's context and keeps it in a four-entry buffer until a core can
take it. A job goes to an idle
core first and otherwise to a core whose pending slot is empty. The
dispatcher also picks the job's one-bit job identifier, which differs from
that of the other job resident on the core and stays with the job when it is
promoted from pending to current.

As soon as a core accepts a job, current or pending, it asks the DMA for the
job's seeds on its lower-priority seed queue, so a pending job's seeds arrive
while the current job runs. When the job becomes current, the sequencer binds
its context, clears the three slot written bits, starts its cycle counter and
starts fetching the program. Instructions issue in order as the scoreboard
allows, and the job ends when its last instruction has completed and every
notice from the DMA has arrived. The core then hands a job end record to the
dispatcher, which posts the completion write through the control port and
bumps ``CQ_TAIL`` when the write response arrives.

Core sequencer
--------------

The sequencer borrows the front end of an in-order processor, without any of
its branch prediction. Program beats (four instructions each) are fetched by
DMA commands as space frees in a 16-entry instruction queue, one command in
flight, never across a 4 KiB page, so fetch runs ahead of issue. A beat is
handed to issue only after its command's notice reports success.

The head instruction is decoded and checked in one stage and issued in the
next. The checks are those of the interface specification's ILLEGAL rule,
including the slot written bits. A refused instruction stops issue, and the
job ends ILLEGAL once what was already issued has drained. A bus error
notice replaces an ILLEGAL status already set, because an instruction can be
refused before the write response of a store ahead of it arrives. An abort
decides the status at the end, unless the end was already presented.

A bus error stops issue as soon as the DMA sees the error response, through a
report of its own (``dma_core_bus_error``, one bit per job identifier). The
failing command's notice, which carries the error and gives the status its
instruction index, comes only when the whole transfer has drained. The report
for a pending job's seed read is kept until the job is current. Commands still
in the current queue at the report leave with a beat count of zero, so they
put nothing on the bus and only return their notices. The DMA takes a command
only when the queue's splitter is free, which for a queue behind a long load
can be hundreds of cycles after the error.

The scoreboard has eight entries and seven resources: the three slots, the
three host buffers and the key memory. An instruction issues when its unit
can take it and no entry in flight holds a read-after-write, write-after-write
or write-after-read hazard with it. Write-after-read matters here because a
store keeps reading its slot long after it issued. The host buffers are
resources because AXI does not order a read behind a write, so an ``HLOAD``
must wait for an earlier ``HSTORE`` to the same buffer to have its last write
response. The key memory is one resource, so key writes and reads of a job
keep program order.

DMA commands carry a four-bit tag, {generation, index}. Index 0 is program
fetch, 1 to 5 are the instruction entries and 6 + job identifier is the seed
fetch. The generation bit flips with every job that takes a job identifier,
so a late notice of an aborted job is ignored.

Compute pipeline
----------------

``apy_exec`` holds two compute streams, so two independent transforms (or a
transform and a pointwise operation) on different slots interleave layer by
layer, and each hides the other's drain. Each stream owns an address
generator that walks its command's issue steps and a second generator that
runs ahead and feeds a small FIFO of twiddle requests. The twiddle latency is
therefore hidden behind the layer barrier instead of adding to it.

An issue step reads the scratchpad three cycles after issue, passes through
the lanes and writes back 17 cycles after issue. A transform waits at each
layer boundary until the previous layer's writes have landed, which costs
about 14 issue cycles, and ``BASEMUL``'s second pass waits for its first pass
the same way. With LANES = 4 a layer of N = 1,024 has 128 issue steps, so one
transform keeps the lanes about 90% busy.

Each butterfly lane (``apy_lane``) is nine stages deep in every mode. The
first stage selects operands and does the additions that need no product, the
next seven are the Montgomery multiplier, and the last adds the product and
corrects by mask. Every result is canonical in [0, q), so nothing grows across
layers, and nothing in the lane branches on data.

The multiplier (``apy_mont_mul``) splits each 32 by 32 product into 16 by 16
partial products. Each partial product is an array of AND gates reduced by 4:2
steps to two rows, a sum and a carry, and the two rows are registered as they
are, so a multiply stage holds no carry chain. The next stage compresses the
rows of all partial products of that multiply to two with 3:2 steps and adds
them in one carry-propagate adder. Its stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - rows of the four partial products of a * b
   * - 2
     - low word of T = a * b and its carry into the high word, high partial
       product summed
   * - 3
     - rows of the three partial products of m = T * qinv mod 2^32, high word
       of T
   * - 4
     - m
   * - 5
     - rows of the four partial products of m * q
   * - 6
     - carry out of the low half of m * q, sum of the high words
   * - 7
     - t and t - q side by side, the canonical one picked by the sign of t - q

The adders of the multiplier, of the lane's first and last stages and of the
twiddle negation are carry-select adders written out with eight-bit blocks,
whose block sums carry a ``keep``. Synthesis otherwise builds each ``+`` as the
smallest adder that meets its own timing estimate, which in the full chip
leaves no room for the wires and the fan-out of the operand registers. With
the blocks kept, a 50-bit sum is an eight-bit ripple and six selects. In stages
3 and 5 the registers that feed two partial products have a second copy, also
kept, so that each copy feeds one AND array.

Scratchpad and address generator
--------------------------------

Each core has eight banks of 768 words of 64 bits, two coefficients a word,
behind ``apy_ram_1r1w``. In the ASAP7 build a bank is six 128x64 register-file
macros. Coefficient pair j of slot p sits in bank B(j), the XOR of the 3-bit
digits of j, at row p * 256 + (j >> 3).

In layer s of a transform one issue step covers a cube of 2 * LANES
coefficients whose indices differ in bit s and in log2 LANES further bits.
When s is not 0 the generator includes bit 0 of the index, so whole words are
read, and it picks the other bits of j so that their positions have distinct
residues mod 3. Those
bits feed different bits of B(j), so the words of one step lie in different
banks at every N and every LANES. Further bits are taken from the lowest
available, so the step's twiddles are consecutive entries of one aligned
group of eight. For example, at LANES = 4 in layer s = 3 a step varies bits
0, 1 and 3 of the index: the two halves of each word, and bits 0 and 2 of j,
which feed different bits of B(j). Results return to the words they
came from, so writes are conflict-free as well, and the forward transform's
bit-reversed output is consumed as it stands by the inverse. There is no
reordering pass.

Pointwise operations read the a group in one cycle and the b group in the
next into an operand buffer, giving LANES results a cycle. ``BASEMUL`` pass
two uses the lanes' MAC2 mode over linked pairs of cycles.

The compute pipeline always wins a bank port. The movers get a port in any
cycle the compute pipeline leaves it free, and a word that has waited 16
cycles for its bank makes the pipeline skip one issue step. A read of a row
in the cycle it is written returns the old contents, which the scoreboard
never lets a program observe.

Twiddle store
-------------

The twiddles are not kept as a table. ``apy_twiddle`` holds two seed buffers
of 64 A entries and 64 B entries, one per resident job (indexed by the job
identifier), and computes zeta[k] = mont(A[k_lo], B[k_hi]) on request with one
Montgomery multiplier per lane. Because a step's twiddles are consecutive
entries of an aligned group of eight, they share one B entry and one row of
eight A entries, which keeps the read muxes small. The A and B tables are each
16 rows of 256 bits behind ``apy_ram_1r1w``, which at 4,096 bits keeps them in
flops. The answer comes ten cycles after the request: the rows are read in the
first cycle, each lane picks its A entry and its own copy of the B entry in the
second, the multiplier takes the next seven, and the last negates by mask for
the inverse transform and for odd ``BASEMUL`` pairs. Because the compute
pipeline fetches twiddles ahead of the steps that use them, this latency does
not show in the lanes' utilization.

This costs LANES multipliers per core, and in return there is no expansion
before a job starts, no tag to get wrong and nothing left over from another
tenant. Seeds are 16 beats per job, read for every job.

Network
-------

``apy_noc`` has two planes built from one module (``apy_noc_plane``). On the
request plane the initiators are the cores and the DMA and the targets are
the sixteen key banks and the cores' target ports. The response plane runs
the other way, so a response never waits behind a request. Flits are 256 bits
with a header of source, destination, type, context, job identifier, tag,
address, fault and last. The plane overwrites the source field with the port
a flit came in on, so a response always returns to the real requester.

Every input has a four-flit FIFO, and its sender holds a credit counter for
it. Every output arbitrates round-robin among inputs with a flit for it and
holds a credit counter for its receiver's FIFO. Credits return one cycle
after the pop. A flit valid at an input appears at the output two cycles
later when nothing is queued. Key-line writes and read responses are two-flit
packets: the output stays locked until the last flit, and an input starts a
packet only when its second flit is already queued or arrives in the same
cycle (senders send both flits back to back, which is asserted). With that
rule a head flit waits for at most one packet of each other input, so at most
2 * (inputs - 1) cycles in which its output holds at least two credits: 16 cycles on the
request plane and 46 on the response plane at eight cores.

The output arbiters start from flops. Each input decodes a flit's route as it
enters and keeps the decoded routes in a shift register beside its FIFO, in
queue order, and its request to each output is registered a cycle ahead from
the next head, count and hold. The only signal that reaches an arbiter
through logic is the sender's valid, which completes a two-flit packet whose
second flit arrives in the same cycle.

A target accepts a read only while it can place the response, and every
initiator reserves room for a response before it sends the request. Those two
rules keep the planes from deadlocking each other.

Key memory
----------

Line address bits 3:0 choose one of sixteen banks, so a polynomial spreads
over all of them. A bank (``apy_keymem_bank``) is 256 lines of 512 bits in
two 256x256 single-port macros behind ``apy_ram_1rw``, with its 256 tags in
flops, and performs one access a cycle. The tag is compared in the cycle the
macro is read, and in the next cycle the data is zero-masked into the bank's
response register, so a read sees one state of the line, never a mix.

The unloaded read takes eight cycles from the request handshake at the
initiator's port to the handshake of the second response flit: one in the
initiator's output register, two through the request plane, one for the
macro access, one into the response register, two through the response plane
and one for the second flit.

After reset every bank writes zeros and tag free into all 256 lines, which
takes 256 cycles, and requests wait in the bank's receive FIFO meanwhile. A
release sweep walks every line again and clears those tagged with the
released context, taking the bank at least every other cycle and spending no
access on lines of other contexts. A request that reaches a line before the
sweep step sees the old owner, and one that comes after sees a free line.

Two details keep the tag array read off the macro's chip enable. A write is
checked against the line named by its low flit, which sits in a register
since the cycle before, so the high flit only has to match that flit's
address and context. The two checks agree whenever the flits match, and a
write whose flits differ is refused either way. The sweep keeps the tags of
its current line and the next one in two registers that load in every cycle
from registered line numbers. The late decision to step only sets a flag
that picks between them in the next cycle. An idle bank rests on line 0 and
follows that line's tag, so a sweep starts without a read of its own.

DMA
---

The DMA serves the dispatcher's control port and two queues per core: one for
the current job and one, at lower priority, for a pending job's seed fetch.
Commands are split into INCR bursts of at most 16 beats that never cross
4 KiB, and up to sixteen bursts are in flight, each in a tracking slot whose
index is its AXI ID.

One burst issues per cycle. Each core offers one burst, from its current
queue when that burst's landing credits and program order allow it and
otherwise from its seed queue, and a round-robin arbiter picks among the cores
and the control port. The offers, and each core's credit count less its
offered length, are formed before the choice, so the grant only selects among
finished values. For the same reason a read slot's destination address and
beat counters are set from the slot record in the cycle after allocation,
which is safe because no beat of the burst can arrive or leave that early.
A write slot's gather address is loaded in that cycle too, and a gather
request sent in it takes its address from the slot record.
The flag that tells the notice and gather choices whether a core has a landing
credit left is kept in a register, formed from the next count.

Read data never stalls the bus. A read burst is issued only when its
destination has room reserved for every beat: a landing credit in the core's
target-port FIFO for each flit the DMA will send there (the core returns one
per flit it pops), or the DMA's own key-line assembly storage. Key lines are
assembled per burst and go out as one two-flit packet once both beats are in,
because read data of different IDs may interleave. Writes pull their data
into a buffer first and send AW only when every beat of the burst is there,
so W never stalls either.

Every command of a core ends with a notice flit to the core's target port.
It travels behind the data of a load on the same path, so when it arrives the
data has arrived too, and the mover passes it on only after every earlier
word has been written to the scratchpad. The notice of a store or key store
is sent after the last write response.

Because a notice waits for its whole transfer, the command table also
reports every SLVERR or DECERR response of a core command to its core at once
(``dma_core_bus_error``), from a register loaded in the cycle of the B or R
handshake in error, so the report comes one cycle after it. Commands of an
aborted job report nothing, and control bursts report in their own
responses.

A command of the job that is already past the core's queue when the error
comes back is stopped in the DMA. Each table entry records the live entries
of its own job at its allocation, so the table knows which commands came
after the failing one. In the cycle after the error response every later
entry is stopped, which reuses the abort's paths: its splitter is emptied and
its slots are marked aborted, so queued bursts leave the AR and AW queues
without an address and read beats are discarded. Unlike an aborted entry, a
stopped entry still sends its notice, without the error, and the failing
command's own bursts all go out. A command taken from the core up to that
cycle is dropped before its first burst, because a command needs three cycles
from acceptance to its first burst.

The response cycle itself needs one more step. The address register of AR or
AW loads the head of its queue in that cycle and raises VALID in the next, so
a burst of a later command could still reach the bus after the error. The
command table therefore also marks, straight from the B and R channels, the
entries that the error will stop (``cmd_entry_stopping``), and both queues
hold back a head burst of such an entry. In the next cycle the stop has marked
its slot and the burst leaves the queue without an address. A burst whose
VALID was already raised stays on the bus until its handshake, as AXI
requires, and a write burst of it finishes with ``WSTRB`` zero. For example,
with an ``HLOAD`` failing on its first R beat in cycle 100 while the next
``HSTORE`` of the job has a burst at the head of the AW queue, that burst is
held in cycle 100 and dropped in cycle 101, and no AW of the ``HSTORE`` is
offered from cycle 101 on.

The dispatcher's control port takes one command at a time into a splitter of
its own. A descriptor is 64-byte aligned and a completion record 32-byte
aligned, so each command is one burst. The burst competes with the
cores in the issue round-robin, takes a tracking slot like any other, and
keeps the command's control tag in the slot's record. The port is ready again
once that burst has issued. A record's data goes into its slot's rows of the
write buffer in the cycle the slot is allocated, and a network response that
wanted the buffer's write port in that cycle waits in its receive FIFO.
Control bursts ignore a core's abort.

Control responses go back in the order the port accepted the commands,
whatever order AXI answers them in. An order FIFO of sixteen slot numbers,
one per tracking slot, holds that order, so it can never overflow. A read
answers with one response beat per data beat as its head entry drains from
the read buffer, and a write answers with one beat once its B has arrived. Every beat carries the tag, an error flag and a last flag. The
port has no ready, so the dispatcher takes a beat in every cycle one is
valid. A read that finishes on the bus behind a slower command waits in its
slot's own rows of the read buffer until the slower one has answered. Because
every slot has rows for a whole burst and ``RREADY`` stays high, a younger
read never blocks an older one.

Host port and dispatcher
------------------------

``apy_host_regs`` is the AXI4-Lite register file. It performs a write once
both its address and data are held and answers a read from one registered
mux a cycle later. Its readies are gated by reset, so the port takes a
transfer in the first cycle after reset. ``apy_dispatch`` holds the
descriptor buffer, core selection, the completion queue, release checks and
abort of running jobs. Its ring engine (``apy_dispatch_ring``) keeps the ring
pointers and drives the DMA's control port, with several descriptor reads and
completion writes in flight at once.

Control tags
~~~~~~~~~~~~

Every control command carries a three-bit tag, which the DMA hands back on
every response beat of the command. The ring engine allocates it from two
tables of four entries, one per kind of command, at the command's choice. An
entry holds the command's ring. A write tag is freed by the write's response
beat. A read tag is held one cycle longer and freed in the cycle the
descriptor is pushed into the buffer or dropped, so that a descriptor always
counts either as a read in flight or as a buffered entry.

.. list-table::
   :header-rows: 1

   * - Tag
     - Command
     - Outstanding at most
   * - 0 to 3
     - descriptor read, two beats
     - four, and never more than the descriptor buffer's free entries
   * - 4 to 7
     - completion write, one beat
     - four

There is no limit per ring, so one ring can hold all eight. Control commands
therefore take at most eight of the DMA's sixteen burst slots. Tags of each
kind are handed out in rotation (0, 1, 2, 3, 0 for reads), and because the
DMA answers in command order, each response frees the oldest tag of its kind.
A bound checker asserts this, so a lost or repeated response shows up
at the first beat after it.

The ring engine builds one command at a time over four cycles. It chooses a
ring and kind, looks up the entry offset, adds the base and presents the
command until the DMA takes it. A chosen command is always presented, even
when its ring is disabled, aborted or stopped in the meantime, and the
response decides what happens to it. The builder does not wait for the
response, so a new command can be chosen in the cycle after the handshake.
Writes and reads take turns when both are waiting. A write is chosen when the
completion queue is not empty and a write tag is free. A read is chosen for
the next ring in round-robin order that passes the fetch rule below, when the
buffer's count plus the read tags held is below four. Both numbers are
registers, and a read tag moves to the buffer's count in one clock edge, so
the sum never undercounts and the buffer never takes a fifth descriptor.

Ring pointers
~~~~~~~~~~~~~

Each ring has two visible counters and two internal ones, all free-running
16-bit counts that setting ``ENABLE`` clears.

.. list-table::
   :header-rows: 1

   * - Pointer
     - Counts
     - Moves
   * - ``SQ_HEAD``
     - descriptors whose data has arrived and counted
     - at the push into the descriptor buffer
   * - fetch pointer F
     - ``SQ_HEAD`` plus the ring's reads in flight
     - up at a read's choice, down when a read is dropped
   * - ``CQ_TAIL``
     - completion writes answered
     - at a write's response
   * - write pointer W
     - ``CQ_TAIL`` plus the ring's writes in flight
     - up at a write's choice

A ring is fetched from while it is enabled, neither aborting nor in error,
``SQ_TAIL != F`` and ``F - CQ_HEAD < 2^SIZE``, all modulo 2^16. Because F
counts the reads in flight, each of them already holds its completion entry.
For example, with ``SIZE`` = 2, ``SQ_TAIL`` = 5, ``CQ_HEAD`` = ``CQ_TAIL`` = 0,
``SQ_HEAD`` = 1
and two reads in flight (F = 3), one more read may go. After it F is 4, and
the ring waits until the host consumes a completion. The rule is computed
from registered counters, which is safe because no second choice comes within
four cycles of the first.

F has one source of increments (a choice) and one of decrements (a drop), and
both can fall in one cycle. F + 1 and F - 1 are formed from the register
alone, bit by bit, because synthesis merged two adders into one behind the
choice. That happens when a read of ring r fails while a
new read of r is chosen, because ``ERROR`` is set only in the next cycle. F
then stays as it is, and the new read is dropped in its own push cycle.

A ring is ``IDLE`` when ``F == SQ_HEAD == CQ_TAIL``. F moves in the cycle of
the choice, so a ring stops being idle before its read leaves the dispatcher.
Configuration writes and ``ENABLE`` need an idle ring, and a release is refused
for a context held in any ring's ``CONTEXT``, so neither can meet a command in
flight.

Descriptor reads
~~~~~~~~~~~~~~~~

The read goes to entry F mod 2^SIZE. Its tag's table entry gives the ring,
and the descriptor takes the next free entry of the buffer, which its choice
reserved. No other response comes between its two beats. The first fills
the low half of an assembly register and the second the high half. In the
next cycle the descriptor is checked, stamped with the ring's ``CONTEXT`` and
pushed into the descriptor buffer, and ``SQ_HEAD`` increments. The push never
waits, because of that reservation. Reads come back in the order they were
issued, so the buffer holds descriptors in fetch order, and a ring's
descriptors are counted in ring order.

A read is dropped instead of pushed when its response has an error or its
ring is aborting or in error in the push cycle. A dropped read frees its
reservation and moves F down, and ``SQ_HEAD`` stays. ``ABORTING`` and
``ERROR`` only clear once the ring is idle, so the reads a ring drops are
always its newest ones and ``SQ_HEAD`` never skips a descriptor. A read of a
ring that was disabled after its choice is pushed and counted like any other.

Completion writes
~~~~~~~~~~~~~~~~~

Records enter the completion queue through a stage register, one a cycle, in
round-robin order from the ending cores and from descriptors that the buffer
retires without running them (a descriptor error or an aborting ring). The
stage holds the chosen core's record and the retired one side by side and
picks between them after the register, because the buffer's grant comes late
and would otherwise load every bit of the record.

A write is chosen by popping the completion queue. It goes to entry W mod
2^SIZE with the phase bit of count W, and W increments. The write is posted,
and the builder goes on with the next command. Every response increments the
ring's ``CQ_TAIL``, then sets the ring's completion interrupt bit if it is
OKAY, or ``ERROR`` and the ring's error bit if it is not. All three show in
the same cycle. A failed write must still count, or ``CQ_TAIL`` would stay
below ``SQ_HEAD`` and the ring would never become idle.

A ring's entries are assigned in the order its records leave the completion
queue, which is the order its jobs ended. Several of them can be in flight,
each burst with its own AXI ID, so host memory may take them in any order. The
DMA still answers in command order, so ``CQ_TAIL`` passes the entries in
order and the interrupt follows it. The host reads its entries in order and
stops at the first one whose phase bit is not new.

A job's host writes still precede its completion. The core sends its job end
only after the notices of its stores, which follow their last write
responses, and the record cannot be chosen before it is queued. Posting
changes nothing behind that point.

Abort, disable and errors
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event on ring r
     - Reads of r in flight
     - Writes of r in flight
     - Ring r then
   * - ``ABORT``
     - waited for and dropped
     - waited for, counted as usual
     - buffered jobs complete ``ABORTED``, running jobs are aborted, and
       ``ENABLE`` and ``ABORTING`` clear once idle
   * - clear ``ENABLE``
     - waited for, pushed and counted
     - waited for, counted
     - fetched jobs run to the end, idle after the last completion
   * - error on a read
     - the failing read and every later one of r dropped
     - counted
     - ``ERROR``, error interrupt, fetched jobs run and complete
   * - error on a write
     - reads of r answered after the failing write dropped
     - the failing one and the others counted
     - ``ERROR``, error interrupt, fetched jobs run and complete

Every control response with an error sets ``ERROR`` and the ring's error
interrupt bit, even on a read that would have been dropped anyway. The abort
of buffered and running jobs follows the ``ABORTING`` level, not the abort
write, so a descriptor pushed in the cycle of the write is retired like the
others. A read
whose data is on the bus just before the abort register write can be pushed
or dropped, depending on how long it waited behind older responses. In both
cases ``SQ_HEAD`` counts exactly the descriptors that get a completion.

The ring engine takes a response in every cycle one is valid, whatever state
the rings are in, so an aborting or failed ring never holds up the responses
of another. Its own responses can wait behind older commands of other rings,
which always answer. Reset clears both tag tables, the ring counters, the
completion queue and the DMA's order FIFO and slots. Commands in flight at
reset are forgotten, which is why the host memory must be reset with the
block.

With at most four descriptors buffered or in flight, fetch delivers at most
four jobs per host read latency L. Eight cores at 90% busy need a job every
T / 7.2 cycles for a mean job time T, so fetch keeps up while T is at least
1.8 L. The tests' host memory answers in 1 to 60 cycles, and a job of
``multicore_c8`` takes about 4,600 cycles.

Reset
-----

There is one clock and one active-low reset, asserted asynchronously and
released through ``apy_rst_sync`` on the second clock edge after ``rst_n``
rises. The synchronizer's first flop is shared, and its second flop has one
copy for each unit of the top (host registers, dispatcher, DMA, network and
key memory) and one for each core. Each copy drives the reset port of its
unit or core alone, and all copies release on the same edge. Every control
flop is reset. Data-path flops and RAM contents are not, and no value of
theirs is used before it is written, which the random-initial-state runs
check.

The path from ``rst_n`` into the synchronizer is the only lasting timing
exception on a reset pin. It is a false path because ``rst_n`` is
asynchronous and the first flop retimes its release. ``make synth`` times
recovery and removal at every other reset pin of the design, from the copy
that drives it, with each copy's net taken as ideal (no load and no wire
delay). The path from the first flop to each copy is an ordinary data path.
Each unit's own layout (``make pnr``) buffers the net behind its reset port
and times every reset pin from that port under the input budget, which stands
for the wire from the copy at the top, as it does for every other signal
between units. Until the reset nets are built, synthesis and placement leave
reset pins untimed, and both runs time them afterwards.
