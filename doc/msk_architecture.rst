Apiary-Mask architecture
========================

Apiary-Mask runs the engine's polynomial programs on first-order masked
data. Every slot of its one core holds two arithmetic shares in two
scratchpads, and the engine's sequencer, compute pipeline and twiddle store
drive both shares at once through masked lanes. What is seen at the block's
ports is in the *Apiary-Mask interface specification*. This document
describes how the block is built, for the people who work on its RTL.

::

        AXI4-Lite                                    AXI4 256-bit manager
            |                                                 |
   +--------v--------+  descriptors, completions  +-----------v-----------+
   | host registers  |<-------------------------->| DMA: read half,       |
   | control: rings, |                            | write half, credits   |
   | jobs, keying    |                            +--+----------------+---+
   +--------+--------+                   share 0   |  ^   share 1     |  ^
       jobs |   ^ ends          target port 0      v  |     port 1    v  |
   +--------v---+-----------------------------------+--+---------------+--+--+
   | masked core: sequencer -> compute pipeline (one flow, two data paths)  |
   |   share-0 scratchpad               share-1 scratchpad                   |
   |   masked lanes (share-0 lane, cross unit, share-1 lane)  <- twiddles    |
   +--------------------------------^---------------------------------------+
                                    | masks, four cycles after their takes
                              +-----+------+
                              | mask unit  |<--- entropy port
                              +------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - host registers
     - ``apy_host_regs``
     - the engine's register file with the block's ID and CONFIG, without
       contexts, and with ``MASK_REGS`` set for the STATUS bits and
       ``RESEED_INTERVAL``
   * - control
     - ``apy_msk_ctrl``
     - the engine's ring engine (``apy_dispatch_ring``), the descriptor queue
       and checks, job hand-over to the core, completions, ring aborts and
       the keying policy
   * - masked core
     - ``apy_msk_core``
     - the engine's sequencer (``apy_seq`` with ``MASKED``), compute pipeline
       (``apy_exec`` with ``SHARES = 2``), twiddle store, one scratchpad, target
       port (``apy_mover``) and port arbiter per share, and the masked lanes
   * - masked lane
     - ``apy_msk_lane``
     - two engine lanes with the refresh stage, cross unit and join stage
   * - mask unit
     - ``apy_msk_mask``
     - the Trivium streams, their seed buffer and the mask reduction
   * - DMA
     - ``apy_msk_dma``
     - control reads and writes, program, seed, load and store transfers,
       landing credits of both target ports and aborts, in a read half
       (``apy_msk_dma_rd``) and a write half (``apy_msk_dma_wr``)

The engine's units are used as they are, with parameters where they differ
only in a count or a latency. ``apy_exec`` has its lanes placed in the core, so
that the engine's core places butterfly lanes and the masked core places
masked lanes on the same ports.

Control
-------

The control unit takes descriptors from the engine's ring engine, which
fetches them round robin over the rings and reserves a place in the
descriptor queue before each read. Each descriptor is checked as it enters
the queue, and the result is stored beside it as one bad bit.

The queue holds four descriptors in registers and shifts toward entry 0 on
every pop, so its head is always entry 0. Every decision on the head starts
at that register: the job offered to the core, a refusal, and the completion
entry of a refused descriptor. A FIFO's read pointer would fan out over all
516 bits of an entry, which with the wires that synthesis estimates leaves
too little of the cycle for the refusal and the completion queue's write
enables behind it. A pushed descriptor lands at the tail. Each entry chooses
between the pushed descriptor and the entry behind it by the count alone,
and may take the pushed one when it lies past the new tail, so the pop
drives only the entries' enables.

The head is handed to the core when the core has room for it, the
descriptor passed its checks and its ring is not aborting. A descriptor
that failed its checks, or whose ring is aborting, is refused instead once
no job is live in the core, and its completion is pushed into the completion
queue in the cycle it leaves, so completions keep fetch order. The
completion is ``DESC_ERROR`` for a descriptor that failed its checks, also
when its ring is aborting, and ``ABORTED`` otherwise. When the ring of a live
job starts aborting, the DMA is told in that cycle and the core in the next
(*Abort*).

Masked core
-----------

One job runs at a time, and the core holds the next one so that its program
fetch and seed load wait only for the running job's end. The sequencer is the
engine's with its masked decode. REFRESH and UNMASK read their slot a in
place of b, and PMUL and REFRESH take the mask unit as a scoreboard resource
(the one the key memory takes in the engine), so at most one mask-taking
instruction runs at a time and masks are taken in program order. A job's
first instruction waits until the mask unit is keyed, and its cycle count
starts at that issue.

The compute pipeline keeps one flow of steps for both shares. Addresses,
enables, twiddles and lane control are computed once and drive both
scratchpads, and only the read words, operand buffers, lane inputs, results
and write data are carried twice, once per share. So the two shares of a
transform run in lockstep and the layer barriers, interleaving of two
commands and fixed latency work as in the engine, with the masked lane's
latency of 11 cycles (``MSK_LANE_LATENCY``).

The pipeline gives REFRESH and UNMASK the engine's pointwise multiply mode,
and the core turns the opcode beside the lane inputs into the masked lane
modes. Every lane takes one mask from each of its two streams for a PMUL
coefficient and one from stream 2l for a REFRESH coefficient. The take is
made ``MASK_LATENCY`` (4) cycles ahead of the lane input, from a lead signal
of the pipeline's flow, so each mask arrives exactly with its coefficient and
the lanes never wait.

With one masked lane (``LANES = 1``) a transform step across a stride above
one still reads two words, because each butterfly needs a word at each of its
legs. The address generator visits such a step twice, and the lane takes the
even coefficients of both words on the first visit and the odd ones on the
second. Each visit writes only its own half of the two words through the
scratchpad's write mask. The second visit reads the words before the first
visit's results land, but it uses only the half that the first visit leaves
alone. The scale pass after an INTT is visited the same way, and every other
step reads and writes one word. The lane then takes one butterfly or one
coefficient every cycle, and it takes its coefficients in increasing order,
so the mask order of the *Apiary-Mask interface specification, Masks* holds
at one lane too. Builds of two lanes or more, the engine's included, never
make a second visit and keep their steps and timing.

Each share has its own target port, the engine's ``apy_mover``, which lands
load beats in its scratchpad and answers the store's read requests. Program
beats, seeds and every notice except a load's come through share 0's port.
A load ends with a notice on share 1's port, after both of its shares have
landed. The core holds that notice in a FIFO until share 0's port has no
parked write left, because share 0's last words may still wait for their
bank when share 1's notice arrives.

Masked lane
-----------

A masked lane (``apy_msk_lane``) holds two engine butterfly lanes
(``apy_lane``), one per share, a cross unit (``apy_msk_cross``) beside them,
a refresh stage in front and a join stage behind. Every mode takes 11 cycles,
the engine lane's nine plus one at each end.

.. list-table::
   :header-rows: 1

   * - Mode
     - Share-0 lane
     - Share-1 lane
     - Cross unit
   * - ``CT``, ``GS``, ``SCALE``, ``PADD``, ``PSUB``
     - the engine mode on a0, b0
     - the engine mode on a1, b1
     - zero operands
   * - ``PMUL``
     - ``PMUL`` of a0 and b0' = b0 + r'
     - ``PMUL`` of a1 and b1' = b1 - r'
     - mont(a0, b1') + r and mont(a1, b0') - r
   * - ``REFRESH``
     - ``PADD`` of a0 and r
     - ``PSUB`` of a1 and r
     - zero operands
   * - ``UNMASK``
     - ``PADD`` of a0 and a1
     - zero operands
     - zero operands

The join stage adds each share's cross sum to its lane's x, which changes
nothing outside ``PMUL`` because the cross sums are zero there. The cross
unit's operand registers load zero in every mode but ``PMUL``, so outside
``PMUL`` no register of it holds share data.

In ``UNMASK`` a1 reaches the share-0 lane through a register of its own that
holds zero in every other mode, and it is ORed into b, which the refresh
stage sets to zero in ``UNMASK``. The engine lane gives ``PADD`` and ``PSUB``
zero multiplier operands because they use no product, so the shares meet
only in the lane's input adders and no multiplier forms mont(a0, a1).

The lanes, the cross unit and the modular adders (``apy_msk_mod_add``) take a
``WIDTH`` parameter, 32 in the block. The ports keep 32-bit words, and below
32 bits the low ``WIDTH`` bits are used. The formal proofs build the lane at
12 bits.

Mask reduction
--------------

The mask unit turns each 64-bit keystream word x into floor(x * q / 2^64) in
``apy_msk_reduce``, three stages and one word a cycle. Stage 1 holds the
half-width partial products of x_low * q and x_high * q as sum and carry
rows, stage 2 adds them after the shared carry-save trees (``apy_csa_tree``),
and stage 3 sums the upper half of x_low * q into x_high * q and keeps the
upper word. Every stage register, the result included, loads zero in a cycle
that carries no word, so a mask or its partial products never stay in the
unit after use.

DMA
---

The DMA takes the ring engine's control transfers one at a time and the
core's commands from its two queues, and turns them into requests of its read
half and its write half. Control transfers go first, then the running job's
command, then seed loads. A load becomes two read requests (share 0, then
share 1 or a zero fill for a one-share load), and a two-share store two write
requests. Each half cuts a request into bursts of at most 16 beats inside a
4 KiB page and keeps up to 16 bursts in flight. Both step the burst address
with the engine's page counter (``apy_page_addr``), which prepares the page
number's increment a cycle ahead, so a half issues at most one burst every
second cycle. That costs nothing at 16 beats a burst.

A read burst reserves its beats, and the notice that ends its request, in the
target port it lands in before its AR issues, so R is always taken. Each
target port of this block has 272 landing entries (``MSK_LAND_DEPTH``),
enough for sixteen bursts of 16 beats with a notice each, so a load of 4,096
coefficients keeps sixteen bursts in flight. The entries sit in
register-file macros behind the RAM FIFO's two output registers. R data
comes back in AR order on ID 0, so each beat belongs to the head of the
route FIFO. Beats are registered once and queued per target port, and a beat
with a notice leaves its queue in two cycles, the beat first.

A write burst first asks its share's target port for its beats, one flit a
cycle. An ask is made only for a free entry of the answer FIFO, which holds
two bursts (32 answers), so the FIFO never overflows. Because the entry is
held from the ask, the port's response credit is returned as soon as the
answer arrives. The answers alternate between two flop FIFOs of 16, because
one array of 32 beats is over the synthesis flow's limit for a flop memory
and a RAM macro cannot clear an entry as it is read. An ask, and a store's
notice, takes a landing credit only while more than a read burst and its
notice (17 credits) are free in that port, so it never waits on the read
half's reserve in the same cycle.

Asked bursts wait in order in an issue queue of four, each with its
address. The head issues its AW once all of its answers are in the FIFO,
which we know from a count of the answers not yet claimed by an issued
burst, because answers come in ask order. W then follows one beat a cycle
and waits only for WREADY, while the next burst's answers fill the other
half of the FIFO.

A store therefore moves at the target port's read rate. The port keeps at
most four reads in flight, each for about five cycles with the scratchpad's
read latency of two, which allows about 0.8 beats a cycle. A store's half
waits until every earlier ask has been answered, so the two target ports
never answer in one cycle. B returns in AW order, and a store's notice goes
out once its last burst is answered. The error responses of a load or store
are summed over both shares, from the transfer's first burst, and a
completion write reports its own response only.

A transfer's notice comes only at its end, behind all of its landed data, so
the DMA also reports a bus error as soon as it sees one, on
``dma_core_bus_error`` (one bit per ``job_id``). The bit of job j is high for
one cycle when an R beat of a program, seed or load burst of job j comes
back with SLVERR or DECERR, two cycles after the beat on the bus, or when a
B response of a store burst of job j does, one cycle after the response. A
job under abort reports nothing, and control transfers report their errors
in their own responses only. The report carries no data, so it is public.

The DMA also keeps a flag per ``job_id``, clear after reset, from the job's
first error response until it takes a command or seed read of the next job
with that ``job_id``. The flag keeps the generation bit of the failed job's
tags and holds only for commands of that generation. The next job's program
fetch can reach the head of the queue before its seed read is served, which
the DMA takes only where no read command waits, and it must not be dropped
as a command of the failed job. A command of a flagged job that reaches the
head of the queue with neither half taken is dropped. Seed reads are never
dropped. A dropped command goes to the write half as a request with no beats,
which sends only its notice, without the error, so the sequencer still clears
its scoreboard entry and takes the job's status and index from the failing
command. The notice of a dropped load thus comes through share 0's port,
which is fine because the core passes the notices of both ports to the
sequencer.

A command that a half took before the error came back can also follow the
failing one: a store taken by the write half while a load's share 1 walks, a
load walking behind a failing store or program fetch, or share 1 of a command
whose share 0 had gone. So the DMA cuts, in both halves, every command of the
job that was taken after the failing one. A command is known by its
``job_id`` and the index of its tag (0 for the program fetch, 1 to 5 for the
sequencer's DMA entries). The sequencer keeps at most one program fetch and
five DMA entries of a job in flight and reuses an index only after that
command's notice has come back, and the DMA holds nothing of a command once
its notice has left. So two commands of one job in the DMA never share an
index, however long one of them takes. A running count would not do, because
stores can finish many times over while one slow load waits, so the counts in
flight have no bound. The order and the cuts are kept per ``job_id``:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits per job
     - Meaning
   * - ``after_q``
     - 6 x 6
     - row i holds the commands taken after command i. When command k is
       taken (its first half, or its drop) row k is cleared and bit k is set
       in every other row. Only rows and bits of commands in the DMA are read
   * - ``cut_q``
     - 6
     - command k is cut. The bit is written when command k is taken and is
       otherwise only ever set

An error response of command f of job j sets the cut bits in row f of
``after_q``. An error on the job's seed read sets all six, and an error on
its program fetch sets all but the fetch's own, because the instructions that
the fetch brings follow every command in flight. A command taken
in the cycle of an error response of its job, or while the flag is set, is cut
as it is taken. A cut therefore stays made for as long as its command is in
the DMA, whatever comes back later. Each walk also keeps its cut in a register
of its own until it ends, and so does a command that waits at the head of the
queue with its share 0 gone, whose share 1 then starts its walk cut. If a
newer command fails first and an older one later, the older one's row holds
the newer command and every command after it, so the second error only adds
cuts. From then on the newer failing command is cut too, and only the older
one's transfer goes on.

The error responses are read where they arrive. The command of a B response
is at the head of the B order. An R beat is registered before it is routed,
so the route FIFO's head belongs to the beat in the R register, a cycle
behind the bus. The read half therefore keeps a second FIFO of 16 entries,
with the kind, ``job_id`` and index of every read burst, pushed with the
route and popped as the last beat of a burst passes on the bus. Its head
names the command of the beat on the bus.

Let C be the cycle in which the error response is on the bus. R and B are
always taken, so C is also the handshake. In cycle C no burst of that job
moves from the read walk into the AR register or from the issue queue into
the AW register, so none is offered from cycle C + 1. A burst already valid
in cycle C stays on the bus, as AXI requires. The flag and the cut bits load
at the end of cycle C and act from cycle C + 1, when the failing command and
the commands ahead of it go on. The other job is never held, and the report
on ``dma_core_bus_error`` keeps its timing.

From cycle C + 1 the halves treat a cut command as follows:

- A cut read walk starts no more bursts. If it owes its command's notice (a
  program fetch, or share 1 or the zero fill of a load), it waits until every
  read burst in flight has landed (route FIFO and R register empty), then
  puts a bare notice with a landing credit of its own into its port's pending
  flits, so the notice still follows its command's landed data. A share-0
  walk just ends, and share 1, taken once share 0 has left the DMA as
  always, ends at once in the same way.
- A cut write walk starts no more bursts once its current burst has asked for
  all its beats. If it owes the notice, it sends it through the store notice
  FIFO once none of the job's bursts is left and that FIFO is empty.
- An asked burst of a cut command at the head of the issue queue is cancelled
  instead of issued, once all of its answers are in and no issued burst has
  a W beat left (the W order, which a burst joins as its AW register loads,
  is empty and W holds no beat), so its answers are next in the answer FIFO. They are popped unsent and cleared
  as usual. If the burst carries its command's notice, the notice is owed and
  is sent once every issued burst of the job has its B.
- The W register loads a beat with WSTRB and WDATA zero if its command is
  cut, or if an error response of its job in the same cycle cuts it. The beat
  loaded at the end of cycle C is the first offered after the response, so
  every beat of a later command first offered from cycle C + 1 is zero. A
  beat already offered keeps its value, and the failing command's beats keep
  their data.
- A cut command's notice carries no error, also where its own response had
  one. The error bit is cleared as the notice enters the DMA's output
  register to its target port, so a notice leaving from cycle C + 2 on
  carries no error if cycle C's response cut its command.

For example, take a job with ``HLOAD s2``, ``HLOAD s0`` and ``HSTORE s2``,
all of two shares, at N = 1,024 and LANES = 2. The write half takes the store
once the first load is done, while share 1 of the second load is still in
flight. When a beat of that share comes back with SLVERR in cycle C, the
store's next burst stays in the issue queue in cycle C. From cycle C + 1 its
walk stops after the burst it is asking for, its asked bursts are cancelled
at the head of the issue queue, and the beats of its bursts already issued
leave with zero strobes and data. Its notice goes once their B responses are
in, and the load's notice carries the error.

The abort path is unchanged. An abort stops a cut walk like any other and
drops an owed notice, and a cancelled burst's answers are still popped. An
asked burst of a job under abort whose command is also cut is cancelled as a
cut burst, so no AW of it follows the error response. No
new path carries data: a cut walk issues a subset of its bursts in their
order, and a cancelled burst's answers are popped while W is empty, so the
share rules below still hold. The bus responses reach only short logic,
which is the hold into the two address registers' load enables, the next
state of the flag and the cut bits, and the W register's strobe select. The
relation between the W head's command and the B or R head's is prepared from
registers, so only the response's valid and error bit are late.

Share order
-----------

The DMA's R register, its answer FIFO and its W register carry both shares.
They follow these rules, so no storage element on the shared path ever holds
share 1 of a beat as its next value after share 0 of the same beat:

- The R and W registers load zero in every cycle without a beat, and the
  answer FIFO clears each entry as it is popped.
- Share 1 of a load is issued only when every share-0 beat has been received,
  the R register is empty and share 0's target port has popped every flit
  (its landing credits are all back).
- Share 1 of a store is asked for only when every share-0 answer has arrived,
  so W sends all of share 0 first.

The target ports' own FIFOs and registers each carry one share only, so
their entries are not cleared. Share 0's port also takes program, seed and
notice flits, which are public, and share 1's port takes share 1 of loads,
the zero fill of a one-share load and the asks of share 1 of a store. The
DMA's checker follows every beat and ask to its port with its tag and fails
if a port ever takes share 1 of a beat after share 0 of it.

Abort
-----

The control unit tells the DMA directly which live jobs belong to an
aborting ring, in the cycle the abort is taken, so no write beat of such a
job leaves with strobes after the abort. An abort of a job stops its walks
between bursts. Its queued commands leave
their queues unserved, its R beats are dropped with their credits returned,
and its write bursts already asked for still issue and finish with WSTRB
and WDATA zero. The DMA takes no new command while an abort is open.

The DMA answers the core once nothing of that job is in flight. Each half
counts the work of each job: the read half a walk, the bursts whose last R
beat has not come and the landed flits not yet sent to a port, and the
write half a walk, the bursts whose B has not come and the notices not yet
sent. The asks and W beats of a write burst all come before its B, so the
burst count covers them. The answer never waits for the other job's work.
That matters when both jobs in the core belong to the aborting ring: the
halted job's walk stays in its walker until its own abort stops it, and the
sequencer sends the two aborts one at a time, in either order.

Keying
------

The control unit counts the started jobs under the current keys. When a
started job ends, the mask unit is told to rekey if the job did not end OK or
if the count has reached ``RESEED_INTERVAL`` (0 acting as 1). A job that
issued nothing reports zero cycles and changes nothing. The mask unit keys
itself after reset.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Rules
   * - ``apy_msk_core_sva``
     - ``apy_msk_core``
     - fixed lane latency, masks taken for exactly the lane inputs that use
       them, one mask-taking instruction at a time, load notices never meet a
       full FIFO, handshakes
   * - ``apy_msk_dma_sva``
     - ``apy_msk_dma``
     - AXI handshakes and burst shapes, no W gap inside a burst, FIFO and
       credit bounds, each job's work counts against the FIFOs, share order
       of loads and stores, the shadow tag (share, beat) of the R register,
       the answer FIFO and the W register, the tags of the beats and asks
       taken by each target port, no AR or AW of a cut command or of a job in
       its error response's cycle, zero W beats of cut commands, command
       indices unique within a job and cuts that only grow
   * - ``apy_msk_ctrl_sva``
     - ``apy_msk_ctrl``
     - completions in fetch order, refused descriptors behind every live job
       and their status,
       no fetched descriptor meeting a full queue, aborts of live jobs only,
       the keying policy
   * - ``apy_msk_top_sva``
     - ``apy_msk_top``
     - no port transfer in reset, RREADY and BREADY high out of reset

Reset
-----

Apiary-Mask has one clock and one active-low reset, released through the
engine's reset synchronizer (*Apiary-NTT architecture*, *Reset*). Its last
flop has one copy for each unit: host registers, control unit, masked core,
mask unit and DMA. The top gates the register port's B and R valids with the
host registers' copy, and the entropy ready and the manager port's RREADY and
BREADY with the copies of the mask unit and the DMA. Reset pins are timed as
in the engine, in ``make synth-msk`` from the copies and in each unit's layout
from its port.

Builds
------

The block is linted, and read by the synthesis lint of ``make elab``, at
``LANES = 1``, 2 and 4. Each top-level test runs in both simulators at the
lane count of its case (2 or 4), and six of them run again at ``LANES = 1``
(``MSK_LANES1_CASES`` in ``dv/msk/msk_tb.mk``). The figures are measured at
``LANES = 2``.
