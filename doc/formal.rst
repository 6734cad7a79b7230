Formal proofs
=============

Four properties of the block are proved with SymbiYosys on small builds of the
RTL: the Montgomery multiplier computes its product, a core and a key bank run
in constant time, no key line reaches a core of another context, and the
network keeps per-source order and moves a waiting flit within a stated bound.
Each proof has a folder in ``dv/formal`` with its ``.sby`` file and a harness
module that instantiates the RTL, drives it only as the protocol allows and
holds the properties. ``make formal`` runs every task listed in
``dv/formal/proofs.txt`` through ``dv/formal/run.sh`` and then the
constant-time miter in both simulators. It
prints one line per task and fails when any task fails, runs out of time or
ends without an answer, or when a simulation ends without its PASS line.

A ``.sby`` file names only its harness and the proof models that stand in for
RTL modules. Every other module is read from ``rtl`` by its name, so a unit
that is split into new files needs no change to the proofs. Harness code that
two checks need is written once. The constant-time harness and its
simulation testbench take both copies of the core and key bank from
``apy_core_ct_pair``, and the two key isolation harnesses share their
requesters, reset and symbolic choices, owner model and bank invariants
(``apy_keymem_fv_*``).

The solvers take immediate assertions and a clocked ``assert property`` of
one expression only, so the harnesses write their properties that way. The
same properties are written again as concurrent SVA for simulation, in the
checkers listed at the end.

Montgomery multiplier
---------------------

``apy_mont_mul`` is built with ``WIDTH = 12`` (``R = 2^12``). For every odd
``q`` with ``3 <= q < 2^11``, ``qinv = -q^-1 mod R``, one operand in ``[0, q)``
and the other in ``[0, 2q)``, the product seven cycles after the operands must
be ``a * b * R^-1 mod q``. The proof has three tasks.

``pipeline`` shows that the multiplier computes, at its fixed latency, the
same partial products, sums and final subtraction as its algorithm, and that
``out_valid`` is ``in_valid`` seven cycles late. The proof's package writes the
algorithm as seven stage functions (``stage1`` to ``stage7``), each of which
forms what one pipeline stage holds from what the stage before it holds, and
``montgomery`` is their composition. The harness runs a reference pipeline of
these functions beside the multiplier, each reference stage loaded with the
same valid as the multiplier's stage, and compares every stage register with
its reference stage. A comparison therefore spans one stage of logic: if stage
2 matches its reference in one cycle, stage 3 matches its own in the next. For
example, stage 5 must hold the partial products of ``m * q``, and the solver
needs only the stage-4 registers that match ``m`` and ``q``, not the products
of stages 1 and 3 that formed them. The proof is by induction of depth 1 with
all inputs free, resets included, so it holds from reset for all time and for
every pattern of ``in_valid``.

``cancel`` and ``result`` are proofs about the one-cycle description alone,
with every input free within the contract. ``cancel`` shows that
``t = a * b + m * q`` is a multiple of ``R`` for the ``m`` the algorithm
forms. ``result`` assumes this and shows that the product is below ``q`` and
equals ``t / R`` or ``t / R - q``. With ``m`` as the witness these two give
``product * R = a * b (mod q)``, which fixes the product because ``R`` is
invertible mod ``q``. We split the proof this way because no solver proved
the whole in ten minutes, while each part takes under a minute.

Constant time
-------------

A two-copy miter gives two copies of a unit the same public inputs and each
copy its own secret inputs, and requires every public output of the copies to
be equal in every cycle. Public are job descriptors and exec commands,
handshakes of the dispatcher and the DMA, credit returns, flit headers and
program beats. Secret are the data of ``SPAD_WR`` and ``SEED_WR`` flits, of
key read responses and key line writes, and the contents of the scratchpad and
key macros. These macros are replaced by models that hold nothing and read
back any value, each copy its own, and the Montgomery multipliers by their
valid pipeline with a free product, since the product is data only. The RAM of
the mover's landing FIFO keeps each row's header and the data of a program
beat or notice, which are public, while the data of a scratchpad or seed beat
reads back as any value, each copy its own, which covers whatever secret the
row held (``apy_ram_1r1w_landing``). The FIFO pads its RAM to 128 rows and
uses the first 32, and the model keeps only those 32, so a row past them
reads back any value. Every valid, ready and credit output must match always, and every header, address,
command and job-end record that travels with a valid whenever it is asserted.
Both copies power up alike (``zinit -all``) and every unknown value is free
per copy (``setundef -anyseq``), so only secrets tell the copies apart. The
first cycle is a reset and the environment is otherwise free, protocol
violations included.

.. list-table::
   :header-rows: 1

   * - Task
     - Units
     - Method
   * - ``exec``
     - ``apy_exec`` at ``LANES = 2`` (address generators, streams, lanes)
     - unbounded
   * - ``bank``
     - ``apy_keymem_bank``
     - unbounded
   * - ``twiddle``
     - ``apy_twiddle`` at ``LANES = 2``
     - unbounded
   * - ``landing_low``, ``landing_high``
     - ``apy_fifo_ram`` as the mover builds it (the target port's landing
       FIFO), one task for each half of the data field
     - unbounded
   * - ``mover``
     - ``apy_mover`` (target port) with its landing FIFO in a stand-in
     - unbounded
   * - ``core``
     - ``apy_core`` at ``LANES = 2`` with its sequencer, scratchpad, key port
       and mover arbiter, and the other three units of the core in stand-ins
     - unbounded

Every task runs ABC's latch correspondence, which merges the flop pairs of the
two copies that are plainly equal, then its signal correspondence, which
proves by induction which of the remaining signals of the two copies hold
equal values, and then PDR on what is left, which for a data-oblivious unit is
nothing. The landing FIFO needs one invariant beyond this. It holds program
beats and notices, whose data is public, in the same bits as secret
scratchpad and seed beats, so the copies agree on an entry's data only where
its header says the data is public. Signal correspondence pairs whole signals
only, so the harness asserts the public part equal for every row of the RAM,
its read register and the FIFO's two output registers (``public_part`` in
``apy_landing_ct_fv``). Signal correspondence proves these assertions along
with the flop pairs, and with them the FIFO's outputs.

The FIFO's miter is split by outputs. Both tasks require equal counts, valids
and headers, and ``landing_low`` compares the public part of data bits 0 to
127 and ``landing_high`` that of bits 128 to 255, so together they prove the
whole miter. Each half leaves the other half's RAM bits outside its cone.

The mover's proof takes the FIFO as proved. In task ``mover`` the FIFO is a
stand-in (``apy_fifo_ram_free``) that gives both copies one free count, push
ready, pop valid and head header, the head's data from the same free value
for a program beat or notice and a free value per copy for a scratchpad or
seed beat. The mover harness asserts the FIFO's pop equal in every cycle,
and its pushes come straight from the harness's public header and data, as
in the landing tasks. Every output of the FIFO comes from a register, so the
two proofs do not lean on each other within a cycle (the argument is given
for the core below).

Both were run once against a planted fault in a copy of the RTL. The mover's
task fails when a scratchpad write is taken only with a bit of its data set,
and ``landing_high`` fails when the FIFO's room for a RAM read depends on a
bit of the pushed data (found by ABC's bounded model check on the task's
model, in its first cycle).

The core's proof is composed from the unit proofs. In the ``core`` task the
compute pipeline, the twiddle store and the mover are replaced by stand-ins
(``apy_exec_free``, ``apy_twiddle_free`` and ``apy_mover_free``), which give
both copies one free value on each public output and each copy its own free
value on everything else. A stand-in thus takes exactly what its unit task
proves, and the core harness proves, as assertions of its own, the condition
under which the unit task proves it:

.. list-table::
   :header-rows: 1

   * - Unit
     - Assumed at the core (stand-in) and proved in the unit task
     - Proved at the core, the condition of the unit task
   * - compute pipeline, task ``exec``
     - command ready, done valid, idle, read and write enables and lookup
       valid are equal in every cycle, and so are the done tag while done
       valid is asserted, the row of a bank while its read enable is asserted,
       row and mask while its write enable is asserted, and the lookup fields
       while the lookup valid is asserted
     - job constants, command valid and command, the mover's steal and the
       twiddle answer's valid are equal in every cycle
   * - twiddle store, task ``twiddle``
     - the answer's valid is equal in every cycle
     - seed write valid and lookup valid are equal in every cycle, the seed
       address while the seed write valid is asserted and the lookup fields
       while the lookup valid is asserted
   * - mover, task ``mover``
     - request and response credits, response valid, landing credit,
       scratchpad read and write requests, seed valid, program beat valid and
       notice valid are equal in every cycle, and so are the response header,
       each requested row, the seed address, the program beat with its job
       and the notice while their valid or request is asserted
     - the scratchpad's read and write grants to the mover are equal in every
       cycle (its network inputs come from the harness as in task ``mover``)

Write data, read data, twiddles, seed data and response data are free per
copy on both sides. The unit tasks assert their outputs in every cycle, reset
cycles included, because the stand-ins take them so. None of the three units
has a path from an input to an output within one cycle (every output comes
from a register), so the unit proofs and the core proof do not lean on each
other within a cycle: by induction over cycles, the units' inputs are equal up
to a cycle, so their outputs are equal in the next, and the core's proof then
gives equal inputs in that cycle too. A change that adds such a path to one of
these units needs this argument made again.

The key bank is not in the ``core`` task. It has no connection to the core in
the miter, and task ``bank`` proves the same miter of it, so ``core`` builds
the pair without it (``KEY_BANK = 0`` of ``apy_core_ct_pair``). The simulation
miter below keeps it.

The proofs leave these to the simulation miter below and to the top-level
``ct_a`` and ``ct_b`` pair:

- the real Montgomery multiplier and the real RAM models, which the proofs
  replace (the multiplier's latency has its own proof), and the units in
  stand-ins together with the rest of the core in one model,
- builds with more lanes, and the dispatcher, DMA and network around a core,
- whole jobs from descriptor to completion on the manager port, which only
  the top-level pair compares.

Key isolation
-------------

One key bank sits behind the network of a single core (``apy_noc`` with
``CORES = 1``, whose two initiators are the core and the DMA). One initiator, one
context ``C`` (not zero) and one line ``L`` of the bank are chosen freely and
held. Requests from the chosen initiator carry ``C``, as a core's requests carry
the context of its job. Every other request field is free, within the credit
rule and with the two flits of a line write back to back. Release sweeps start
at any time, and so does a reset of the network and the bank together. The
first cycle is a reset, so the proof starts with the reset sweep.

Neither the bank nor the network looks at data, which lets the proof paint
data instead of storing it. The macros are replaced by a model whose read
returns all ones when the line read is ``L`` and its owner at the access is
not ``C``, and zeros otherwise. The owner is kept by the harness from the tag
updates the bank decides, not read from the bank's tag flops, so a stale tag
in the bank's compare shows as a failure. The property is that every response
flit delivered to the chosen initiator carries only zeros.

The proofs are unbounded, by k-induction. A property about one response is not
inductive alone, because an arbitrary state can hold painted data anywhere in
the pipeline, so the harness states where painted data may be and proves each
of these statements as an assertion of its own:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it holds
   * - the harness's owner of ``L`` equals the bank's view of it, a pending
       tag write included
     - tag flops
   * - count and pointers agree, and a held request of the chosen initiator
       carries ``C``
     - receive FIFO of the bank
   * - requests and responses name one of the two initiators (network proof
       only)
     - receive FIFO, mask stage, response queue and output register
   * - a response is a read response of two flits or a write
       acknowledgement, a kept read carries a read response, and a kept read of
       context ``C`` has no paint
     - mask stage
   * - a response to the chosen initiator carries ``C``, and a response of
       context ``C`` carries zeros
     - response queue and output register, the second half included
   * - requests hold the source the network stamped, the second flit of a
       packet sits right behind its first on the same route, and the
       sender's credits, the FIFO and the returning credit add up to the FIFO
       depth
     - input FIFOs of both network planes
   * - the decoded route of every queued flit matches its FIFO entry, and the
       registered requests match the head
     - route queues and requests of both network planes
   * - a locked output has the second flit of its packet at the head of the
       locked input
     - outputs of both network planes
   * - a response routed to the chosen initiator carries zeros
     - input FIFOs of the response plane

The bank's invariants sit in one module (``apy_keymem_fv_invariants``) that
both harnesses use, and the network's are in the network harness. Task
``bank`` proves the bank alone, where the source of a request is free and the
network's stamping is taken as given, and every invariant there is
1-inductive. Task ``network`` proves the bank behind the network, where the
lock of a two-flit packet needs two steps. Both hold from reset for all time,
for a symbolic line.

Task ``cover`` shows that painted data can reach the other initiator, which
means the painting is live. It starts the bank where its reset sweep has
ended, with every line free, because the sweep of 256 cycles is beyond the
reach of a cover run from reset. The proofs do not need that start.

Network
-------

``apy_noc_plane`` is built with three inputs and two outputs, output depths 2
and 3. Senders keep the credit rule and send the two flits of a packet back to
back. Every flit carries its sender in its data. One sender and one output,
chosen freely, tag two flits with sequence numbers 1 and 2. Receivers pop at
any time, so credits return at any time.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
   * - ``credits``
     - every credit is held by a sender, waits in an input FIFO or is on its
       way back, and likewise at the outputs, so no FIFO overflows
   * - ``fifo``
     - the input FIFO alone delivers tagged flits in order, once each, and
       only after they entered
   * - ``order``
     - the tagged flits arrive in order and each once
   * - ``sent``
     - no tagged flit arrives before it was sent
   * - ``route``
     - the tagged flits arrive only at their output
   * - ``packets``
     - the second flit of a packet follows its first on the next cycle from
       the same sender, and no flit carries an unknown sender
   * - ``bound``
     - a head flit waits at most ``2 * (INPUTS - 1)`` cycles in which its
       output holds at least two credits
   * - ``cover``
     - both tagged flits arrive

``order``, ``sent``, ``route``, ``packets`` and ``bound`` assume the credit
accounting of ``credits`` and the FIFO order of ``fifo``, both proved on their
own, because a solver that unrolls the FIFOs can neither count credits nor
tell which entry holds which flit. Every other flit behaves as the tagged ones
do, because the plane never looks at data, so the tags cover every pair of
flits. With the bound and order, every flit is delivered once its receivers
keep returning credits.

The bound counts only some of the cycles a flit spends at the head of its
input FIFO. A cycle counts when the flit is the first (or only) flit of its
packet, is not moved on in that cycle, and its output holds at least two
credits, enough for a two-flit packet. A cycle in which the output holds fewer
credits does not count, whatever the flit's own length, because how many such
cycles pass depends only on how fast the receiver pops. The counter restarts
when the flit leaves. With three inputs the proof gives at most four counted
cycles. At the built sizes the bound is 16 cycles on the request plane (nine
inputs) and 46 on the response plane (24 inputs) at eight cores, which the
network checker below counts the same way in every top-level simulation.

Results
-------

The figures below come from one run of ``make formal`` as CI runs it, two
tasks at a time (``FORMAL_JOBS=2``), on the eight-processor machine while
other work shared it (load average 2 to 4). ``run.sh`` starts the tasks in the
order of their processor time in ``dv/formal/proofs.txt``, longest first, and
reports each task's wall time and processor time. The whole ``make formal``
took 700 s, the Verilator simulation and its build included. Each task's
limit is set in its ``.sby`` file: 600 s for the Montgomery tasks, 900 s for
key isolation and 1,200 s for the others. Processor times on this machine
vary with the work beside them. The ``cancel`` task, whose proof did not
change, took 12 s in an earlier run and 33 s on the day of this one.

CI may run the proofs on two processors beside its other steps, so a task
there gets about half a processor, and every task must still finish within a
third of its limit. In the run of ``.ci/run`` on a clean clone, the ``mover``
task as it was then (FIFO and port in one miter) took 646 s of wall time for
343 s of processor time, past that margin. It is now split into
``landing_low``, ``landing_high`` and ``mover``, whose rows below were
measured after the split, each task pinned to one processor, once alone and
once beside a busy process pinned to the same processor. The machine was
shared with other work at a load average near 20, so the wall times alone
already include waits. A whole ``make formal`` after the split, on two
processors (``FORMAL_JOBS=2``) while the machine ran at a load average near
30, passed all 50 tasks and both simulation miters of each block in 17
minutes. Its longest task was the network's ``order`` with 207 s of wall time,
and no task took more than a fifth of its limit. After the MAC array took
one modulus pipeline for all lanes and the lane its compressor tree from a
module of its own, the same run passed again in 11 minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Processor time
     - Wall time alone
     - Wall time beside a busy process
     - Limit
   * - ``landing_low``
     - 53 s
     - 148 s
     - 173 s
     - 1,200 s
   * - ``landing_high``
     - 57 s
     - 185 s
     - 205 s
     - 1,200 s
   * - ``mover``
     - 12 s
     - 27 s
     - 37 s
     - 1,200 s

.. list-table::
   :header-rows: 1

   * - Proof, task
     - Result
     - Depth
     - Engine
     - Time
     - Processor time
   * - Montgomery, ``pipeline``
     - pass
     - unbounded (k-induction, 1)
     - smtbmc, Bitwuzla
     - 23 s
     - 22 s
   * - Montgomery, ``cancel``
     - pass
     - combinational
     - smtbmc, Bitwuzla
     - 29 s
     - 29 s
   * - Montgomery, ``result``
     - pass
     - combinational
     - smtbmc, Yices
     - 2 s
     - 1 s
   * - constant time, ``exec``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 15 s
     - 16 s
   * - constant time, ``bank``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 15 s
     - 19 s
   * - constant time, ``twiddle``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 2 s
     - 2 s
   * - constant time, ``landing_low``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 148 s
     - 53 s
   * - constant time, ``landing_high``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 185 s
     - 57 s
   * - constant time, ``mover``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 27 s
     - 12 s
   * - constant time, ``core``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 38 s
     - 43 s
   * - key isolation, ``bank``
     - pass
     - unbounded (k-induction, 1)
     - smtbmc, Boolector
     - 80 s
     - 80 s
   * - key isolation, ``network``
     - pass
     - unbounded (k-induction, 2)
     - smtbmc, Yices
     - 90 s
     - 99 s
   * - key isolation, ``cover``
     - reached at step 9
     - 12
     - smtbmc, Yices
     - 56 s
     - 58 s
   * - network, ``credits``
     - pass
     - unbounded (k-induction, 4)
     - smtbmc, Yices
     - 1 s
     - 2 s
   * - network, ``fifo``
     - pass
     - unbounded
     - ABC pdr
     - 2 s
     - 2 s
   * - network, ``order``
     - pass
     - unbounded
     - ABC pdr
     - 154 s
     - 153 s
   * - network, ``sent``
     - pass
     - unbounded
     - ABC pdr
     - 61 s
     - 62 s
   * - network, ``route``
     - pass
     - unbounded
     - ABC pdr
     - 93 s
     - 93 s
   * - network, ``packets``
     - pass
     - unbounded
     - ABC pdr
     - 123 s
     - 124 s
   * - network, ``bound``
     - pass
     - unbounded
     - ABC pdr
     - 80 s
     - 80 s
   * - network, ``cover``
     - reached
     - 16
     - smtbmc, Yices
     - 3 s
     - 3 s
   * - constant time, simulator
     - pass
     - 6,000 cycles, 4 jobs
     -
     - 1 s
     -
   * - constant time, Verilator
     - pass
     - 6,000 cycles, 4 jobs
     -
     - 61 s with its build
     -

Every proof holds for all time. ``cancel`` and ``result`` are combinational,
and the others are unbounded and start from reset. The key isolation proofs
name the bank's tag, FIFO, mask-stage and output registers and the network
planes' input FIFOs, route queues, registered requests, locks and output
registers, the constant-time proof of the landing FIFO names its rows, read
register and output registers, the mover's stand-in of the FIFO names its
ports, and the core's stand-ins name the ports of the
units they replace, so a change to those units may need the invariants or
stand-ins restated. The network proof covers the plane, not the routing and
source stamping of ``apy_noc``, which the key isolation proof exercises at one
core.

Checkers in simulation
----------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
     - Runs in
   * - Montgomery product
     - ``apy_mont_mul_formal_sva``, bound to ``apy_mont_mul``
     - every top-level test (``make top``)
   * - network order, nothing lost or duplicated, head flit bound
     - ``apy_noc_formal_sva``, bound to ``apy_noc_plane``
     - every top-level test (``make top``)
   * - key isolation
     - ``apy_keymem_formal_sva``, bound to ``apy_keymem_bank``
     - every top-level test (``make top``)
   * - constant time
     - ``apy_core_ct_sva`` in ``tb_core_ct``
     - ``make formal``
   * - RNS constant time
     - ``apy_rns_ct_sva`` in ``tb_rns_ct``
     - ``make formal``

The three bound checkers are in the bind list, so every top-level test runs
them in the simulator, and in Verilator for the builds of one and two cores.
The Montgomery checker compares ``product * 2^WIDTH mod q`` with
``a * b mod q`` for operands within the multiplier's contract (one operand
below q, the other below 2q, and q' matching q). Other operands are legal
inputs of the block with unspecified results, so their products go
unchecked. The network checker keeps every flit in flight per source and
output and requires each delivered flit to be the oldest of one of them, and
counts the wait of each head flit as the ``bound`` task does. The
key checker follows each access of a bank to its response and requires zeros
from a read whose access missed. The constant-time checker compares the public
outputs of two copies of a core and a key bank, which ``tb_core_ct`` runs with
the same jobs and key requests and different random secrets.

Apiary-RNS
----------

Three properties of the RNS block are proved: the lane gives the
specification's result for any data and key words, the DMA lands every read
beat exactly once, where its request said and in request order, and the block
runs in constant time. The harnesses are in ``dv/formal/rns/lane_reduce``,
``dv/formal/rns/dma_landing`` and ``dv/formal/rns/ct``. The lane's tasks hold
in every state, and the other tasks for all time from reset.

Lane arithmetic
~~~~~~~~~~~~~~~

``apy_rns_lane`` is proved with ``WIDTH = 12`` and two coefficient groups, so
its accumulator is 28 bits wide (``2 * WIDTH + 4``) and it has the same
Montgomery step and six masked subtractions as the 32-bit build. The proof has
two halves. The stage tasks show that the pipeline computes, stage by stage, a
one-cycle description of its algorithm (``algorithm`` in the proof's package).
The algorithm tasks show that this description gives the specification's
result for every accumulated V, and so for any data and key words.

Each stage task starts the lane in a free state, checks nothing in the first
cycle, and checks in the second that every stage register that was written
holds its step applied to what the stage before it held a cycle earlier.
Because the state is free, this covers every state the lane can reach, and
chained along the pipeline the steps give the description. Rows that a
partial-product array wrote are assumed in the first cycle to add up within
their word, and the high sum of stage 7 to stay below ``2^16 + 2^12``, which
the tasks of the stages that wrote them show.

.. list-table::
   :header-rows: 1

   * - Task
     - Stages
     - Checked in the second cycle
   * - ``front``
     - 1
     - the four partial products of ``a * b``, each as two rows whose sum is
       the half-word product, and the term's group, first and last flags
   * - ``accumulate``
     - 2
     - the accumulator of the term's group holds, as the sum of its two
       rows, its old sum (zero on a first term) plus the product's eight
       rows, a last term sends that sum on as V with the p and p' of its
       cycle, and stage 2 is valid exactly after a last term
   * - ``middle``
     - 3 to 6
     - V split into its low word and high part, the partial products of
       ``m = V * p' mod 2^WIDTH``, m itself and the partial products of
       ``m * p``
   * - ``back``
     - 7 to 13
     - the carry out of the low words of ``m * p``, the high sum, t, each
       masked subtraction, and the result with its valid

Stage 2 adds the product's eight rows and the accumulator's two in a tree of
eight 3:2 compressors. Given the tree and the plain sum at once, Bitwuzla did
not decide their equality in 300 s, so ``accumulate`` takes the tree's
arithmetic from six lemma tasks. Their harness rebuilds the tree on the lane's
own rows as a list of rows after each compressor, where a compressor replaces
three neighbouring rows by its sum and carry rows. Level 1 does this at rows
0, 2 and 4, level 2 at rows 0 and 2, and the last three compressors at row 0. The total of a list is its rows added one at a time
from row 0, mod ``2^28``. Every lemma holds in any state with every input
free, so one cycle proves it.

.. list-table::
   :header-rows: 1

   * - Task
     - Lemma
   * - ``tree``
     - the first list totals the accumulator's two rows plus the product's
       eight, and the rebuilt tree ends in exactly the lane's two output
       rows, bit for bit
   * - ``level1``
     - each of the three compressors of level 1 keeps the total of the list
   * - ``level2``
     - each of the two compressors of level 2 keeps the total
   * - ``level3``, ``level4``, ``level5``
     - the compressor of that level keeps the total

``accumulate`` assumes every lemma in every cycle. The lane's output rows are
then the last list, whose total equals that of the first list through the
eight compressor lemmas, which is the accumulator plus the product. Each step
is a small identity that a solver proves in seconds. The split holds only as
a whole. ``accumulate`` alone passes for a lane whose tree is wrong, because
it assumes the lemmas, so stage 2 is proved only when all seven tasks pass. The
rebuilt tree follows the lane's placement of compressors, so a lane with a
different tree fails ``tree`` until the placement in the proof's package
(``compressor_row``) is changed with it.

The algorithm tasks take the description alone, for every odd p from 3 to
``2^11 - 1`` with ``p * p' = -1 mod 2^12`` and every V of 28 bits. They write
every product as the sum of its half-word partial products, because the
solvers did not decide a whole-word product against the lane's partial
products in time.

.. list-table::
   :header-rows: 1

   * - Task
     - Assumes
     - Shows
   * - ``cancel``
     - nothing
     - ``V + m p`` is a multiple of ``2^WIDTH``
   * - ``defined``
     - ``cancel``
     - the description's m and result are those of the specification's
       reduction (``reduce`` in the package)
   * - ``bound``
     - V at most 32 products of a word and a value below p
     - t is below ``33 p``
   * - ``range``
     - ``bound``
     - the result is below p
   * - ``congruent``
     - ``cancel`` and ``bound``
     - ``t * 2^WIDTH = V + m p`` and ``result + j p = t``, where j counts the
       multiples of p taken off t

With ``m - j 2^WIDTH`` as the witness, ``congruent`` gives
``result * 2^WIDTH = V (mod p)``, and with ``range`` the result is
``V * 2^-WIDTH mod p``. We show the congruence by this identity because the
solvers did not decide it as a remainder within ten minutes.

Three planted faults were each run once in a copy of the RTL. A level 4
compressor fed the sum row of level 2 in place of its carry row, and a carry
row missing one of its three majority terms, both fail ``tree``. A first term
that does not clear the accumulator fails ``accumulate``.

The 32-bit build is checked in simulation only, by the lane's unit test
(``make unit``) and the block tests.

Read landing
~~~~~~~~~~~~

The harness drives the read half of the DMA (``apy_rns_dma_rd``) with free
descriptor reads, table bursts, tile and key requests and job stops, and free
AR, R and RREADY-hold timing. A responder sends R beats only for bursts whose
AR has gone, in order, and tags every beat with its count, so the landed data
names the beat it came from. One request, chosen freely when it is accepted,
is watched. We prove the following for it, and because the choice is free,
they hold for every request:

- its burst goes out on AR with the page offset and length of its request
  (the address bits above the offset only ride along),
- it lands in its turn, after every request accepted before it, on the port of
  its kind, beat by beat, with the data of its own R beats in order, at its
  tile block and beat index, key beat, or table slot and row,
- a drained tile or key request lands as one beat with write low and last
  high, and a drained table burst lands nothing,
- its landing closes after exactly its beats, and the table done event comes
  with the last burst of a table, carrying its job, and at no other landing,
- RREADY is low exactly while the write-back holds it, so the watched beats
  land correctly whatever the hold does, and at most one landing port is
  active per cycle.

The property alone is not inductive, because an arbitrary state can hold
anything in the route FIFO. The harness therefore relates the read half's
state to its own counters of requests accepted, bursts sent, beats asked for,
beats sent and requests landed, and proves each relation as an assertion of
its own:

.. list-table::
   :header-rows: 1

   * - Invariant
     - State
   * - pointers in range, the count equals requests accepted less requests
       popped, and the FIFO is not full in the cycle after a pop
     - route FIFO
   * - the drained count equals the drained entries, which all sit behind
       every entry with a burst, and a descriptor read is never drained
     - route FIFO and drained count
   * - the AR register holds the last burst of the FIFO with its length, and
       bursts accepted less bursts sent is one exactly while it is valid
     - AR register
   * - beats asked for equal the beats sent plus the rest of every burst in
       the FIFO whose AR has gone, and at most ``8 * BURSTS`` beats are open
     - responder counters against the FIFO
   * - the head beat counter is zero for an empty FIFO or a drained head and
       within the head's length
     - head beat counter
   * - a landing beat that does not close its request is beat ``head - 1`` of
       the head entry, with its fields, row and data tag
     - landing stage
   * - the watched request sits in the FIFO at the place its sequence number
       gives, with its fields, its burst in the AR register or its first beat
       tag matching the beats ahead of it, and its landed beats counted; or it
       is leaving, with its last beat in the landing stage
     - watched request

Every invariant is 1-inductive, so the proof runs by k-induction of depth 1,
with ``BURSTS = 3`` (task ``landing``) and ``BURSTS = 4`` (task
``landing_wide``). The read half's rules
involve only the head of the route FIFO, its tail, the drained count and the AR
register, so three places are enough for every order of them: a request with a
burst at the head, a drained request behind it and a new burst arriving
behind both, which is the case that the drained count has to stop. Two places
are not enough for that case: a copy of the read half whose burst gate ignores
the drained count still passes at ``BURSTS = 2``, and fails at ``BURSTS = 3``
four cycles after reset. ``BURSTS = 3`` also exercises a pointer
that wraps before a power of two, and ``BURSTS = 4`` one that wraps at it, as
the built depth of 16 does. Task ``cover`` shows that a watched tile, a table
burst marked last, a drained key tile, a drained table burst and a descriptor
read each complete, and that a watched beat lands while the write-back holds
RREADY low.

Constant time
~~~~~~~~~~~~~

The interface specification lets a job's cycle count and addresses depend on
its descriptor, the outcome of its table check and the timing of the host
memory, and on nothing else. We prove this unit by unit, with table words
taken as public (see below), with the engine's
method: two copies of a unit get the same public inputs and each copy its own
secret inputs, RAMs hold nothing and read back any value per copy, the
lanes' partial products are free per copy, both copies power up alike, the
first cycle is a reset and reset is free after it. ABC's latch
correspondence, signal correspondence and then PDR prove every public output
equal, in every cycle and reset cycles included, because the next unit's
proof takes them so.

.. list-table::
   :header-rows: 1

   * - Public
     - Secret
   * - descriptors and completions, table words, register traffic, every
       request, operation, handshake, stop and event with its timing and
       status
     - tile and key words in R beats, the contents of the tile buffer, key
       FIFO and output buffer, the lanes' results and W data

A field that travels with a valid (an address, a landing's block and beat, a
job index) is public while its valid is asserted. At other times each copy
gets its own value, so a unit's proof also shows that it ignores such a field
while the valid is low.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit
     - Outputs required equal
   * - ``ctrl``
     - ``apy_rns_ctrl`` with the ring engine, job unit and the three walkers
     - every output in every cycle: ring status, completions, control port
       command, table, read and write requests, stops, table checks and
       block operations, each with its valid
   * - ``table``
     - ``apy_rns_table`` with ``apy_rns_table_check``
     - the check answer's valid and slot, and each slot RAM's enables, its
       read address while read and its write address while written
   * - ``stores``
     - ``apy_rns_tile``, ``apy_rns_keyfifo``, ``apy_rns_obuf``, each in a
       miter of its own at ``MACS = 8``, 16 and 32, all in one task
     - every RAM's enables, and its addresses and write mask while enabled;
       for the output buffer also its freed and block-valid outputs
   * - ``dma_read``, ``dma_data_low``, ``dma_data_high``, ``dma_write``
     - ``apy_rns_dma``, at its built size
     - read side: AR and RREADY, the control port's handshakes, table and
       read request readies, table done and data error events, the landing
       ports with their write, last, block, beat, slot and row fields and
       their landed strobes; data: the landing register while it holds a
       descriptor or table beat, control port responses, table landings with
       their words; write side: AW, W strobes and WLAST, BREADY, write
       request ready, writes done, the output buffer's reads and pops; each
       valid and ready in every cycle, each field while its valid is
       asserted
   * - ``mac``, ``mac16``, ``mac32``
     - ``apy_rns_mac`` with its lanes, the tile buffer, key FIFO and output
       buffer, at ``MACS = 8``, 16 and 32
     - operation ready, job done with its job, tiles and key tiles freed,
       RREADY hold, lane-busy, every read and write-back address of the tile
       buffer, key FIFO and table store, every output-buffer write row and
       last flag, and the output buffer's freed and block-valid outputs

The control unit takes no secret input, so its task gives both copies the same
inputs, except that a field that travels with a valid is each copy's own while
the valid is low. The table store's task gives each copy its own table words
and requires the answer's valid and slot equal but not its error bit, which is
the outcome of the check. Its checker walks a table in a number of steps fixed
by the sizes of the check, so its timing does not depend on the words. Task
``stores`` holds nine miters, one for each store at each built ``MACS`` (the
tile buffer's rows are 16 words wide at ``MACS = 8`` and 16), because each
takes about a second.

The DMA's miter is split by outputs, as the landing FIFO's is. Every task
holds the whole DMA, and together they require every output that the single
task did: ``dma_read`` the handshakes, events and landing fields of the read
side, ``dma_data_low`` and ``dma_data_high`` the low and high 128 bits of the
data it passes on (descriptor beats in the landing register and control port
responses, table landings, each with its other fields) and ``dma_write`` the
write side. The data took 150 s of processor time as one task, and 28 to 61 s
for each half in different runs. R data is the same in both copies except on a
beat that the copy's own route FIFO assigns to a tile or key burst, where each
copy takes its own word. The choice is wired, not assumed, because signal
correspondence draws its candidate pairs from simulation, which would not keep
such an assumption. The landing register holds public and secret beats in the
same bits, so the harness asserts it equal only while it holds a descriptor or
table beat, and signal correspondence proves this with the flop pairs.

The DMA therefore takes table words as public, while the table store and MAC
array tasks show that they do not depend on them. A run of the read side
that gave each copy its own table beats as well was stopped after four
minutes of PDR without an answer. So the composed result below holds for
public table words, and timing independence of the table words (other than
the check outcome) is proved for the table store and MAC array only.

The ``mac`` harness connects the MAC array by port name and builds the stores
beside it. A port that is added to ``apy_rns_mac`` and not connected becomes
a free value per copy, so the proof then fails until the harness gives it its
public or secret source, and a port that is removed fails elaboration.

Composition
^^^^^^^^^^^

``apy_rns_top`` holds no logic of its own beyond the reset synchronizer and
the host register unit. Each unit's proof assumes its inputs equal as the
table below states, and each of those inputs is an output that another
unit's proof requires equal, or a port of the block. Task ``top`` checks
this on the RTL, as the engine's ``core`` task does for a core: it builds
two copies of ``apy_rns_top`` with every unit in a stand-in
(``apy_rns_*_free``) that gives both copies one free value on each output its
unit's task requires equal (while valid, where the task requires it so) and
each copy its own on everything else, and requires every input port of
every unit equal as that unit's task takes it, and every public output of the
block equal. The host register unit and reset synchronizer are real. A copy
of the top that fed a bit of the key FIFO's read data to the control unit's
key-freed input fails it.

.. list-table::
   :header-rows: 1

   * - Unit, task
     - Inputs assumed equal (while valid: only while their valid is asserted)
     - Established by
   * - control, ``ctrl``
     - ring configuration, enables and aborts
     - host register unit, from the register port
   * -
     - control port ready, response valid and (while valid) response, table,
       read and write request readies, table done, data error and writes
       done (while valid)
     - ``dma_read``, ``dma_write``
   * -
     - check answer valid, slot and error (while valid)
     - ``table`` (valid and slot); the error bit is the check outcome, public
       by the interface specification
   * -
     - operation ready, job done with its job (while valid), tiles and key
       tiles freed
     - ``mac``
   * - DMA, ``dma_read``, ``dma_data_low``, ``dma_data_high`` and
       ``dma_write``
     - AXI readies, B and R handshakes, IDs, responses and last flags, R data
       of descriptor and table beats
     - the host memory, public by definition
   * -
     - control port command and valid, table, read and write requests with
       their valids, stops
     - ``ctrl`` (every cycle)
   * -
     - RREADY hold
     - ``mac``
   * -
     - output block valid
     - ``stores`` and ``mac``
   * - table store, ``table``
     - table landing valid, slot and row (while valid); its words are
       public at the DMA but each copy's own in this task
     - ``dma_read``, ``dma_data_low``, ``dma_data_high``
   * -
     - check valid and check
     - ``ctrl`` (every cycle)
   * -
     - MAC array read valid, slot and row (while valid)
     - ``mac``
   * - MAC array with its stores, ``mac``
     - block operation and valid
     - ``ctrl`` (every cycle)
   * -
     - tile and key landing valids, their write, last, block and beat
       (while valid), landed strobes, output-buffer read valid, beat (while
       valid) and pop
     - ``dma_read``, ``dma_write``; the table rows read are each copy's own
       in this task
   * - tile buffer, key FIFO, output buffer (``stores``)
     - landing and read fields, write-back and output rows (while valid)
     - ``dma_read`` and ``mac``
   * - host register unit (no task)
     - register port, the control unit's ring status, completions written
       and ring errors
     - the register port; ``ctrl`` (every cycle)

The host register unit is the engine's, with no secret input and no RAM, so
its outputs follow from public inputs alone. Without contexts it only resets
a ring's context register, and the frontend drops that register and leaves
its value free, so task ``top`` holds it at its reset value of zero by an
assumption. The control unit does not read it, but a register read of it
would otherwise differ between the copies.

Unlike the core's stand-ins, some of these units do have paths from an input
to an output within one cycle (a DMA ready follows the control unit's valid,
and a RAM address follows the MAC array's read request), so we argue over the
first cycle in which any of the signals above differ. Among the signals that
differ in that cycle, take one that none of the others reaches through logic
within the cycle. Such a signal exists because the top has no combinational
loop, which ``make elab`` checks. Its unit's public inputs are equal in every
earlier cycle, and those that reach it within the cycle are equal in this one.
Its unit's task takes its inputs free in every cycle, so it covers a run with
these values in which the unit's other inputs are equal too, and shows the
signal equal, which is a contradiction. The same holds for a field that is
compared only while its valid is asserted, because each task gives that field
a free value per copy while the valid is low. With the block's ports split as
in the first table, every public output of ``apy_rns_top`` (AXI4-Lite
responses, AR, AW and W strobes, BREADY, RREADY and ``irq``) is one that a
task above requires equal.

Each new miter was run once against a planted fault in a copy of the RTL,
and each failed as it should: a tile buffer write mask and a key FIFO slot
counter gated by a landing data bit, an output buffer block count gated by a
result bit, a table check answer gated by a table word bit, the control
unit's table done taken from the event's error bit while its valid is low,
and lane-busy gated by a table row bit at ``MACS = 16``. The last two were
found by ABC's bounded model check on the task's model (at cycles 10 and 5),
which is quicker than PDR at finding a failure in these large models.
Earlier, the DMA miter failed with RREADY gated by a landed data bit and the
MAC array's with lane-busy gated by a lane result bit.

The proofs leave these to simulation:

- the real RAMs and partial-product arrays, which the proofs replace,
- whole jobs through the block, which only the top-level pair ``rns_ct_a``
  and ``rns_ct_b`` compares (``make test``), and the units on real RAMs and
  lanes, which the simulation miter below runs for the MAC array with its
  stores and the table store.

``tb_rns_ct`` (``make formal``) runs two copies of the MAC array at ``MACS =
16`` with its tile buffer, key FIFO and output buffer, and two copies of the
table store, with the real RAMs and lanes, on the same random public inputs
for 20,000 cycles with resets in between, each copy with its own random
landing data, table words and table rows. ``apy_rns_ct_sva`` compares what the
``mac``, ``stores`` and ``table`` tasks compare, every strobe in every cycle
and every field while its valid is asserted. The inputs are random, so few
operations find their operands landed (39 to 68 operations in a run at seeds 1
to 3). It fails on the tile buffer's planted fault above in both simulators.

Results
~~~~~~~

The tasks were run one or two at a time on an eight-core machine shared with
other work. The constant-time tasks were each pinned to one processor while
the machine ran at a load average near 28, so their wall times include
waits.

.. list-table::
   :header-rows: 1

   * - Proof, task
     - Result
     - Depth
     - Engine
     - Time
     - Processor time
   * - RNS lane, ``front``
     - pass
     - 2
     - smtbmc, Yices
     - 6 s
     - 6 s
   * - RNS lane, ``middle``
     - pass
     - 2
     - smtbmc, Yices
     - 16 s
     - 15 s
   * - RNS lane, ``back``
     - pass
     - 2
     - smtbmc, Yices
     - 7 s
     - 7 s
   * - RNS lane, ``tree``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 5 s
     - 4 s
   * - RNS lane, ``level1``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 8 s
     - 8 s
   * - RNS lane, ``level2``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 6 s
     - 5 s
   * - RNS lane, ``level3``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 2 s
     - 2 s
   * - RNS lane, ``level4``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 2 s
     - 2 s
   * - RNS lane, ``level5``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 2 s
     - 2 s
   * - RNS lane, ``accumulate``
     - pass
     - 2
     - smtbmc, Bitwuzla
     - 16 s
     - 16 s
   * - RNS lane, ``cancel``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 25 s
     - 25 s
   * - RNS lane, ``defined``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 14 s
     - 13 s
   * - RNS lane, ``congruent``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 25 s
     - 25 s
   * - RNS lane, ``bound``
     - pass
     - 1
     - smtbmc, Bitwuzla
     - 1 s
     - 1 s
   * - RNS lane, ``range``
     - pass
     - 1
     - smtbmc, Yices
     - 1 s
     - 1 s
   * - read landing, ``landing``
     - pass
     - unbounded (k-induction, 1)
     - smtbmc, Bitwuzla
     - 4 s
     - 4 s
   * - read landing, ``landing_wide``
     - pass
     - unbounded (k-induction, 1)
     - smtbmc, Bitwuzla
     - 6 s
     - 5 s
   * - read landing, ``cover``
     - every cover reached by step 11
     - 24
     - smtbmc, Yices
     - 6 s
     - 5 s
   * - RNS constant time, ``ctrl``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 56 s
     - 48 s
   * - RNS constant time, ``top``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 11 s
     - 11 s
   * - RNS constant time, ``table``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 2 s
     - 2 s
   * - RNS constant time, ``stores``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 2 s
     - 2 s
   * - RNS constant time, ``dma_read``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 6 s
     - 6 s
   * - RNS constant time, ``dma_data_low``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 50 s
     - 44 s
   * - RNS constant time, ``dma_data_high``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 29 s
     - 29 s
   * - RNS constant time, ``dma_write``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 4 s
     - 4 s
   * - RNS constant time, ``mac``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 37 s
     - 35 s
   * - RNS constant time, ``mac16``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 55 s
     - 49 s
   * - RNS constant time, ``mac32``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 150 s
     - 120 s

The longest RNS constant-time tasks were also run beside a busy process
pinned to the same processor, as two processes share one in CI: ``mac32``
took 219 s of wall time, ``ctrl`` 93 s and ``dma_data_low`` 82 s, each within
a third of its 1,200 s limit. Before the split, the DMA's single task took
317 s of processor time with signal correspondence alone and 156 s with latch
correspondence first.

The landing proofs use Bitwuzla because Yices took 455 s of processor time
for the induction step at four bursts, far past the margin of a third of its
limit once CI runs other steps beside it, and Boolector and ABC's PDR had not
decided it in 10 minutes. Bitwuzla decides it in seconds. It still fails the
copy of the read half whose burst gate ignores the drained count, at
``BURSTS = 4`` in the induction step and, as a bounded run, four cycles after
reset.

The landing invariants name the route FIFO, AR register, head beat counter and
landing stage of the read half, and the DMA miter names the route head and
landing register, so a change to those may need the harnesses restated.

The landing properties are also checked in simulation. The DMA's own checker
(``apy_rns_dma_sva``) keeps every request in a shadow queue and checks the
landing order, place, beat count, drained beats, RREADY rule and landed data.
``apy_rns_formal_sva``, bound to ``apy_rns_dma_rd``, adds the rest: every
burst on AR carries the full address and length of the next request with a
burst, and the table done event comes exactly with the landing of a table's
last burst, with its job. The constant-time properties are checked in
simulation by ``tb_rns_ct`` (section *Constant time* above).

Apiary-Mask
-----------

The masked block's proofs are in ``dv/formal/msk``: the mask reduction
(``reduce``), the masked lane's mode registers and results (``lane``), share
separation of the masked lane (``share``), share order and clearing on the
DMA's shared path (``dma_share``), the constant-time miters of its units
(``ct``) and the target port's miter at the block's landing depth
(``port``).

Mask reduction
~~~~~~~~~~~~~~

The mask reduction (``msk/reduce``, task ``width8``) is proved against
floor(x * q / 2^(2W)) at W = 8, that is 16-bit keystream words and 8-bit
moduli, with the same three-stage pipeline as the 32-bit build. The pipeline is
feed-forward and each stage register that feeds a result was loaded in the
cycle before, so the output in any cycle is set by the inputs of the three
cycles before. The solver starts from a free state and checks the outputs from
the fourth cycle on, which is a bounded run of depth 4 that covers every cycle
of every run. The same run checks that each stage register and the result
register hold zero in every cycle that carries no word. At W = 12 the solver
had not finished after five minutes. The 32-bit reduction is checked in
simulation by its unit testbench.

Mode registers
~~~~~~~~~~~~~~

The masked lane's mode registers (``msk/lane``, task ``modes``) are proved
at full width for all time from a free state with every input free: the cross
unit's four operand registers and its mask register hold zero in every cycle
that follows a lane input other than ``PMUL``, the ``UNMASK`` operand
register holds zero after every input other than ``UNMASK``, the share-0
lane's own b operand holds zero in ``UNMASK``, and the share-0 lane's
multiplier operand registers hold zero a cycle later, so ``UNMASK`` joins
the shares only in the lane's input adders.

The masked lane's results are proved at 12 bits (``WIDTH = 12``) for every odd
q from 3 to 2^11 - 1 with its qinv, and every w, share, mask and r' below q.
Tasks ``shares_ct`` to ``shares_unmask`` take one mode each. The lane is
feed-forward with a fixed latency of 11 cycles, so the solver starts from a
free state without reset and checks the output of the first input after 11
cycles, a bounded run of depth 12 that covers every input. The lane takes an
input in every cycle of these runs, and gaps between inputs are left to the
unit testbench. The four Montgomery multipliers are replaced by stand-ins
whose product is free below q (zero for a zero operand), because the solver
did not finish one multiplier against the expression of ``mont()`` in ten
minutes. Each task checks that every multiplier receives the operands of its
``mont()`` term in the specification's table (mod q, one below q and the other
below 2q, with the input's q and qinv), that an unused multiplier receives
zeros, and that both shares equal the table's results bit for bit with each
``mont()`` replaced by its multiplier's product. The Montgomery tasks above
prove the multiplier at the same width, so together these give the table's
results. The expected values are written in the proof from the table of
instructions in the *Apiary-Mask interface specification* and the engine's
*Arithmetic* section.

Tasks ``sum_ct`` to ``sum_unmask`` prove, on the specification's
expressions alone, that the two shares' results of each mode sum modulo q to
the engine's result on a = a0 + a1 and b = b0 + b1 for every mask, with
``mont()`` written as Montgomery's reduction with qinv. Sums of several
residues modulo a free q are hard for the solvers, so only ``REFRESH`` and
``UNMASK`` are proved at 12 bits. The others run at the widest width tried
that finished in about two minutes of processor time, which covers only small
moduli. The unit testbench checks the same sums at 32 bits on random inputs.

.. list-table::
   :header-rows: 1

   * - Task
     - Width
     - Moduli
     - Depth
     - Engine
     - Processor time
     - Limit
   * - ``modes``
     - 32
     - every q
     - unbounded (PDR)
     - ABC ``pdr``
     - 29 s
     - 300 s
   * - ``shares_ct`` to ``shares_unmask``
     - 12
     - odd q from 3 to 2,047
     - 12, from a free state
     - ABC ``bmc3``
     - 26 s to 34 s each
     - 300 s
   * - ``sum_refresh``, ``sum_unmask``
     - 12
     - odd q from 3 to 2,047
     - combinational
     - ABC ``bmc3``
     - 11 s and 0 s
     - 900 s
   * - ``sum_padd``, ``sum_psub``, ``sum_scale``
     - 6
     - odd q from 3 to 31
     - combinational
     - ABC ``bmc3``
     - 87 s, 71 s and 39 s
     - 900 s
   * - ``sum_ct``, ``sum_gs``
     - 5
     - odd q from 3 to 15
     - combinational
     - ABC ``bmc3``
     - 110 s and 120 s
     - 900 s
   * - ``sum_pmul``
     - 4
     - 3, 5 and 7
     - combinational
     - ABC ``bmc3``
     - 3 s
     - 900 s

At 12 bits ``sum_padd`` did not finish in five minutes, at 8 bits neither
``sum_padd`` nor ``sum_scale``, and at 5 bits ``sum_pmul`` did not. The
processor times come from runs two tasks at a time on the shared
eight-processor machine (``make formal`` runs them through ``run.sh`` in the
same way).

Share separation
~~~~~~~~~~~~~~~~

``apy_msk_share_fv`` builds two copies of ``apy_msk_lane`` at full width. In
task ``lane0`` both copies take the same public inputs (valid, mode, twiddle,
q and qinv), the same masks and the same share 0, and each copy its own share
1. Every register of share 0 must then match between the copies in every
cycle: the refresh stage's share-0 operands, every register of the share-0
engine lane, the cross unit's share-0 operands, its share-0 sum and output
registers, and the share-0 output register. So must every public register
(valids, moduli, modes and twiddles of both lanes and the cross unit), the
cross unit's mask registers and the ``UNMASK`` operand register, and the cross
unit's share-1 operands in every cycle that follows an input other than
``PMUL``. Task ``lane1`` is the same with the shares swapped. Both copies
power up at zero and every input is free, resets included, so the tasks hold
from power-up for all time.

The Montgomery multipliers are stand-ins (``apy_mont_mul_share``) that keep
the valid pipeline of the real one and take their product from a free value.
A multiplier whose operands match in both copies, as those of the equal
share's engine lane do, gives both copies one free product. Its operands are
among the registers the task compares, and the real multiplier is a pipeline
of its operands alone, so it would give both copies the same product too. The
multipliers of the other share give each copy its own product.

The cross product of the equal share, mont(a0, b1') in ``lane0``, has
operands that differ between the copies. For any two such products there is
a mask r that makes mont(a0, b1') + r the same in both copies, and that r is
as uniform as the first, which is what "masks chosen so that each cross term
is equal" means. The harness gives both copies one free value for this
product and the same r, which makes the cross sum the same, as such a choice
of r would. The task thus shows that share 1 reaches share 0 only through
this one product. With r the same in both copies, a path from r itself into a
share-0 register would not be seen, so task ``mask_r`` gives both copies the
same shares and masks except r, which is each copy's own in ``PMUL``. Every
register ahead of the cross sums and the join must match: both engine lanes,
the refresh stage and the cross unit's operands. So r reaches the shares only
through the cross sums.

``UNMASK`` joins the shares on purpose, so in ``lane0`` both copies take the
same a1 in ``UNMASK``. In ``lane1`` it is the equal share anyway.

Each task fails on a planted fault in a copy of the RTL: the ``UNMASK``
operand register loaded in every mode (``lane0``), the cross unit's share-0 b
operand taken from share 1 (``lane0``), share 0's cross sum formed from the
other product (``lane0``), the share-1 engine lane given a0 in ``REFRESH``
(``lane1``), and share 0's refreshed b formed with r instead of r'
(``mask_r``).

Share separation is proved for the masked lane, and share order for the
DMA's shared path (below). These are not proved:

- that each share's scratchpad, target port and write-back path carry only
  their own share (the masked core wires one instance per share, and no
  proof checks the wiring),
- the compute pipeline, which carries the words of both shares under one
  flow of addresses,
- the multipliers' arithmetic, which the stand-ins replace and which the
  property does not depend on.

DMA share order
~~~~~~~~~~~~~~~

The DMA carries both shares in turn through its R register, its answer FIFO
and its W register (*Apiary-Mask architecture*, *Share order*). The interface
specification (*Timing and share separation*) requires that none of them
holds share 1 of a coefficient as its next value after share 0 of the same
coefficient, and the architecture clears each of them once its beat is
consumed. ``apy_msk_dma_share_fv`` proves both rules on one copy of
``apy_msk_dma`` with its read and write halves (``msk/dma_share``).

We chose a tag harness over a two-copy miter. The rule is about the order of
the values one register holds, which a tag kept beside the register states
directly. A miter would need the environment to know which R beat carries
which share before the DMA has routed it, and it would show that share-1
data stays out of a register at some time, not in which order the register
takes the two shares.

The first cycle is a reset and every other input is free, with these
assumptions:

- the control port and the core's command and seed queues hold a request
  until it is taken,
- the core's commands are programs of 1 to 16 beats, loads and stores of
  N = 64 or 128 (8 or 16 beats, the smallest the sequencer issues) and seeds
  of 16 beats, and a command's tag index is 0 to 5, as the sequencer gives
  its program fetch and its five DMA entries,
- a target port returns a landing credit only for a flit it has taken, and
  answers only asks the write half has made (counted as they are made, a
  cycle before they reach the port, so a port may answer a cycle early),
- B comes only for a write burst whose last W beat has been sent.

R is free: beats may come in any cycle, with any RLAST and any response,
and so are B's responses, so bus errors cut commands at any point of the
proof. A beat is
labelled with the burst at the head of the route FIFO, which is its AR's
because R returns in AR order on ID 0. Every data word (R data, the ports'
answers and control write data) carries one free bit and zeros above it.
The DMA moves and clears words whole and never looks at their bits, so what
is proved for one bit holds for all 256, and the model stays small.

.. list-table::
   :header-rows: 1

   * - Task
     - Proved
   * - ``read``
     - the R register and the control response register hold zero in
       every cycle without a beat, and the R register never takes a beat of
       share 1 of a load in the cycle after a beat of share 0 (of any beat,
       so of the same one too)
   * - ``write``
     - every entry of both answer FIFO halves outside the occupied part is
       zero, no answer arrives at a full half, the W register holds zero
       without a strobed beat, and the control write data register holds
       zero once its beat has gone to W
   * - ``asks``
     - the asks to the two target ports, in the order they leave the DMA,
       never ask share 1 of a beat right after share 0 of it
   * - ``w_order``
     - the W register never takes share 1 of a beat straight after share 0
       of it

An answer FIFO entry is cleared as it is popped and written only while free,
so it holds zero between any two answers and needs no tag. The W register
can take beats back to back, so ``w_order`` watches one beat, chosen freely
and held, and tags its two shares' answers through the FIFO halves (by the
halves' own pointers) into W. It assumes that each port answers its asks in
order with the ask's beat in the header, as the target port does, and takes
from ``asks`` that the answer order never goes from share 0 of a beat to
share 1 of it. In a store of two shares, share 1's first ask follows share
0's last, which is the store's last beat while share 1 starts at the first,
so the two differ in every store of two or more beats. The proof of
``asks`` needs that bound, which the command assumption gives.

Tasks ``read`` and ``asks`` are proved by ABC's PDR after signal
correspondence, ``write`` and ``w_order`` by k-induction of depth 2. The
properties alone are not inductive, so each task also proves helper
invariants, and all of a task's assertions are proved as one property
because they hold only together. The invariants are these:

- the pointers of the route FIFO and of each answer half agree with their
  counts, and the answer halves take turns,
- the route never holds a share-1 load burst right behind a share-0 one, and
  holds none of share 0 while share 1 of a load is walked,
- every answer entry is free, asked or answered, and only the port of the
  store being walked has asks in flight,
- while share 0 of a two-share store is walked, its next beat, asks left and
  beats left add up to the command's end, and until share 1 asks, the last
  ask was the store's last beat,
- in ``w_order``, no two answers next to each other in FIFO order are share
  0 and then share 1 of the watched beat, and the newest answer is the last
  that arrived.

The harness names the route FIFO, the answer FIFO halves, the R, W and
control registers and both walkers' state, so a change to those may need it
restated.

Two tasks were run against planted faults in a copy of the RTL. ``read``
fails when the share gate of the read half lets share 1 of a load start at
any time (in the fifth cycle, on the invariant that no share-0 load burst is
in the route while share 1 is walked), and ``write`` fails when the answer
FIFO is built without clearing on pop (in the eighth cycle, on an entry
that keeps its answer). ``asks`` fails, in its own assertion and in the tenth
cycle, when one-beat loads and stores are allowed and the two invariants
that need two or more beats are left out. In a one-beat store of two shares
the ask for share 1 of the beat directly follows the ask for share 0 of it,
so the proof covers stores of two or more beats only. Whether W would then
take both shares back to back was not checked. The sequencer issues no
store shorter than eight beats. No fault was planted for ``w_order``.

The pending flit FIFOs of the read half, the flit and output registers and
the target ports' own FIFOs each carry one share, because the DMA routes a
beat by its burst's share, and have no tags. The testbench's checker
(``apy_msk_dma_sva``) follows every beat to its port and still checks the
landing order there.


Constant time
~~~~~~~~~~~~~

The constant-time miter of the masked block is composed from unit miters, as
the engine's and RNS's are (``msk/ct``). Two copies of a unit take the same
public inputs and each its own secret inputs, both copies power up alike,
every unknown value is free per copy, the first cycle is a reset, and every
public output must match in every cycle. Secret are the share data of loads
and stores, scratchpad contents, lane results, twiddles, masks and entropy
words. The block's miter gives both copies the same masks, but no task below
needs that, because each copy takes its own masks or entropy words.

.. list-table::
   :header-rows: 1

   * - Task
     - Unit
     - Secret inputs
     - Compared
   * - ``exec``
     - ``apy_exec`` at the masked core's parameters: ``LANES = 2``,
       ``SHARES = 2``, the masked lane's latency of 11 cycles and the mask
       lead of 4
     - scratchpad read data of both shares, twiddles, lane results
     - as in the engine's ``exec`` task, and the mask lead's valid, the lane
       valid, and while they are asserted the lead's opcode and the lane's
       opcode, modulus, modes and first flags
   * - ``mask``
     - ``apy_msk_mask`` at ``LANES = 2`` with its seed buffer, Trivium
       streams and reductions
     - entropy words
     - entropy ready, keyed, keying, mask valids
   * - ``dma_read``, ``dma_target``, ``dma_write``
     - ``apy_msk_dma`` with both halves, one task for each group of outputs
     - R data of every beat, store data in the target ports' response flits
     - ``dma_read``: AR with its valid, control port ready, response valid,
       tag, error and last, the core's command and seed readies, abort done.
       ``dma_target``: the target ports' request valids and headers, and a
       notice's error bit. ``dma_write``: AW with its valid, W valid, last and
       strobes, response credits
   * - ``core``
     - ``apy_msk_core`` at ``LANES = 2`` with its sequencer (``MASKED =
       1``), notice queue, scratchpads, port arbiters and job start, and the
       other units in stand-ins
     - scratchpad contents, lane results, twiddles, masks, store data
     - every handshake, command, end record and state of the sequencer's
       ports, landing and response credits, response headers, the mask
       unit's job start, modulus and takes
   * - ``top``
     - ``apy_msk_top`` at ``LANES = 2`` with its reset synchronizer, host
       registers and control unit, and the other units in stand-ins
     - R data, entropy words
     - every output of the block but W data

The DMA tasks give each copy its own R data on every beat, descriptors,
programs and twiddle seeds included, although these are public. They show
that no R data steers the DMA, but not that the DMA passes a public beat on
unchanged. Task ``dma_pass`` proves this for descriptors on one copy of the
DMA: the response to a control read carries the R beat of two cycles before
as it came, every other control response carries zero data, and a notice to
a target port carries nothing but its error bit. The whole
DMA miter took 227 s of processor time as one task, and its outputs are
split into three tasks so that each keeps within a third of its limit on two
busy processors.

Task ``core`` is composed as the engine's ``core`` task. The compute
pipeline (task ``exec``), the twiddle store (the engine's task ``twiddle``,
which proves ``apy_twiddle`` at ``LANES = 2``, the build the masked core
uses) and each share's target port (tasks ``landing_low``, ``landing_high``
and ``mover`` in ``msk/port``, below) are stand-ins that give
both copies one free value on each output their task proves public, and each
copy its own value on everything else. The masked lanes are stand-ins whose
outputs are all free per copy, because their results are data and their
valid goes unread. The harness asserts the inputs of each stand-in as its
task takes them: the compute pipeline's job constants, command, steal and
twiddle valid in every cycle, the twiddle store's seed and lookup requests
while valid, and the scratchpad grants to both target ports in every cycle.

Task ``top`` composes the block the same way, with the masked core, mask
unit and DMA in stand-ins (``apy_msk_core_free``, ``apy_msk_mask_free`` and
``apy_msk_dma_free``). It asserts the inputs of each as tasks ``core``,
``mask`` and the DMA tasks take them, and every public output of the block: the
register port's readies, valids and read data, the interrupt, the entropy
ready, and AR, AW, W strobes and last, BREADY and RREADY. The control unit
is real and has no secret input. Like the RNS ``top`` task, this one holds
the register port's context registers at zero by an assumption, because
the block has no contexts and the frontend leaves them free. Without it, a
read of a context register differs between the copies. The DMA stand-in
gives both copies the same data for descriptor beats to the control unit,
which task ``dma_pass`` justifies, and for program and seed beats to the
target ports, which no task proves. The DMA is taken to pass them on as
they came from host memory.

The masked core builds each target port with 272 landing entries
(``MSK_LAND_DEPTH``, sixteen bursts of 16 beats with a notice each), where
the engine has 32. Tasks ``landing_low``, ``landing_high`` and ``mover`` in
``msk/port`` prove ``apy_mover`` at ``CORE_ID = 0`` and ``RX_DEPTH = 272``
as the engine's three tasks of the same names do at 32, with the same
split of the FIFO's miter by data bits and the same FIFO stand-in in the
``mover`` task. The engine's RAM model keeps every used row, and at 272 rows
Yosys had not finished preparing the model (a netlist of 185 MB) after nine
minutes, when we stopped it. The depth matters to the proof only through
that number of rows, because every row is handled alike. A row's public part
is equal in both copies after a cycle if it was before and the row was not
written, or if the flit written was equal in its public part. So the model in ``msk/port``
(``apy_ram_1r1w_landing``) keeps one row, chosen freely and held, and a read
of any other row returns one free row, the same in both copies, with each
copy's own free data in place of a scratchpad or seed beat's. That free row
stands for any row whose public part the copies agree on, which is what the
task proves for the watched row. Since the watched row can be any row, this
holds for every row, and a read in one cycle returns a row as it was in the
cycle before, so the argument is an induction over cycles. The FIFO's
pointers, counts and output registers are the RTL's at ``DEPTH = 272``, with
their 9-bit widths and the wrap after row 271. The model gives the rows past
271 of the 384 the macros hold the free row too, so the proof needs no
invariant on the pointers' range. Task ``landing_low`` fails on a planted
fault in a copy of the RTL that folds a data bit of the pushed flit into its
header on the way into the RAM (in the fourth cycle).

The argument over cycles is that of the RNS ``top`` task (*Apiary-RNS,
Composition*). The Mask's units have paths from an input to an output within
one cycle too (the DMA's control port ready follows the command), and the
block has no combinational loop, which ``make elab`` checks.

Each task fails on a planted fault in a copy of the RTL: ``exec`` when the
lane valid is gated by a bit of a lane result, ``mask`` when the entropy
ready is gated by a bit of the entropy word, ``dma_target`` when a target
port's flit valid is gated by a bit of the flit's data (after 319 s of
processor time), ``core`` when the mask take of r' is gated by a bit of a
lane result, and ``top`` when the control unit's keying policy reads an end
record's cycle count while its valid is low.

The proofs leave these to simulation and to the top-level test
``msk_timing`` (equal cycle counts for different secrets and entropy):

- the real RAMs, multipliers, lanes and Trivium streams, which the proofs
  replace or leave out of the compared cone,
- the DMA's pass-through of program and seed beats, named above,
- whole jobs through the block, which no simulation miter of the Mask
  compares yet (the engine's ``tb_core_ct`` and the RNS ``tb_rns_ct`` have no
  Mask counterpart).

The miters compare two copies, so they have no single-copy form in a bound
checker. The properties above that hold for one copy are checked in
simulation too: the mode registers by ``apy_msk_lane_sva`` and
``apy_msk_cross_sva``, and the DMA's descriptor path of task ``dma_pass`` by
``apy_msk_dma_ct_sva``, bound into ``apy_msk_dma``, which passed the
block's smoke test (``make unit-msk_core_smoke``) in both simulators.

Results
~~~~~~~

The figures below come from one run of ``make formal`` with two tasks at a
time (``FORMAL_JOBS=2``) on the eight-processor machine while other work
shared it (load average 5 to 6). The whole run passed all 63 tasks and the
four constant-time simulations in 867 s of wall time and 1,587 s of
processor time. The limit is 300 s for ``modes``, 900 s for ``width8`` and
1,200 s for the other Mask tasks. The share-separation and constant-time
tasks took at most 50 s of processor time (``dma_pass``), so each keeps
within a third of its limit on half a processor. ``width8`` took 127 s of
processor time and 169 s of wall time here, and 104 s and 122 s of wall time
in the two clean-clone CI runs of the landed tree, more than a third of the
300 s it had, so its limit was raised to 900 s; the proof is unchanged.

The target port's and the DMA's tasks were run one or two at a time on the
shared machine with ``sby`` in their folders, and are listed below with the
wall and processor time of that run. The two longest were also run pinned
to one processor beside a busy process pinned to the same processor, as two
processes share one in CI. ``asks`` then took 316 s of wall time for 158 s
of processor time, and ``w_order``, both of its solver processes on that
processor, 254 s for 127 s. Both keep within a third of their 1,200 s limit.

With the target port and DMA share-order tasks in, the whole ``make formal``
of 86 tasks passed in both clean-clone CI runs of the landed tree
(verification plan, *Continuous integration*): in 2,837 s of wall time on
two processors and 1,640 s on six, beside the other steps. Its longest tasks
took 126 s (``rns/ct`` ``mac32``) on two processors and 130 s (``width8``)
on six, and no task took more than a third of its limit.

.. list-table::
   :header-rows: 1

   * - Proof, task
     - Result
     - Depth
     - Engine
     - Time
     - Processor time
   * - reduction, ``width8``
     - pass
     - 4, from a free state
     - smtbmc, Bitwuzla
     - 169 s
     - 127 s
   * - mode registers, ``modes``
     - pass
     - unbounded
     - ABC pdr
     - 23 s
     - 23 s
   * - share separation, ``lane0``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 10 s
     - 11 s
   * - share separation, ``lane1``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 10 s
     - 12 s
   * - share separation, ``mask_r``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 12 s
     - 14 s
   * - constant time, ``exec``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 8 s
     - 9 s
   * - constant time, ``mask``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 25 s
     - 27 s
   * - constant time, ``dma_read``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 8 s
     - 9 s
   * - constant time, ``dma_target``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 10 s
     - 11 s
   * - constant time, ``dma_write``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 9 s
     - 9 s
   * - constant time, ``dma_pass``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 49 s
     - 50 s
   * - constant time, ``core``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 13 s
     - 14 s
   * - constant time, ``top``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 44 s
     - 48 s
   * - target port at 272 entries, ``landing_low``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 4 s
     - 4 s
   * - target port at 272 entries, ``landing_high``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 5 s
     - 5 s
   * - target port at 272 entries, ``mover``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 15 s
     - 16 s
   * - DMA share order, ``read``
     - pass
     - unbounded
     - ABC scorr and pdr
     - 8 s
     - 8 s
   * - DMA share order, ``write``
     - pass
     - k-induction, depth 2
     - smtbmc, Yices
     - 12 s
     - 13 s
   * - DMA share order, ``asks``
     - pass
     - unbounded
     - ABC scorr and pdr
     - 169 s
     - 168 s
   * - DMA share order, ``w_order``
     - pass
     - k-induction, depth 2
     - smtbmc, Yices
     - 107 s
     - 107 s
