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
row held (``apy_ram_1r1w_landing``). Every valid, ready and credit output must match always, and every header, address,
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
   * - ``mover``
     - ``apy_mover`` (target port and its landing FIFO)
     - unbounded
   * - ``core``
     - ``apy_core`` at ``LANES = 2`` with its sequencer, scratchpad, key port
       and mover arbiter, and the other three units of the core in stand-ins
     - unbounded

Every task runs ABC's latch correspondence, which merges the flop pairs of the
two copies that are plainly equal, then its signal correspondence, which
proves by induction which of the remaining signals of the two copies hold
equal values, and then PDR on what is left, which for a data-oblivious unit is
nothing. The mover needs one invariant beyond this. Its landing FIFO holds
program beats and notices, whose data is public, in the same bits as secret
scratchpad and seed beats, so the copies agree on an entry's data only where
its header says the data is public. Signal correspondence pairs whole signals
only, so the harness asserts the public part equal for every row of the FIFO's
RAM, its read register and its two output registers (``public_part`` in
``apy_mover_ct_fv``). Signal correspondence proves these assertions along with
the flop pairs, and with them every output of the miter.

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
reports each task's wall time and processor time. The proofs took 1,272 s of
processor time in all, the longest task was ``mover`` (343 s), and the whole
``make formal`` took 700 s, the Verilator simulation and its build included.
Each task's limit is set in its ``.sby`` file: 600 s for the Montgomery tasks,
900 s for key isolation and 1,200 s for the others, so every task finished
within a third of its limit. Processor times on this machine vary with the
work beside them. The ``cancel`` task, whose proof did not change, took 12 s
in an earlier run and 33 s on the day of this one.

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
   * - constant time, ``mover``
     - pass
     - unbounded
     - ABC lcorr, scorr and pdr
     - 343 s
     - 384 s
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
registers, the constant-time proof of the mover names the rows and output
registers of its landing FIFO, and the core's stand-ins name the ports of the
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

The three bound checkers are in the bind list, so every top-level test runs
them in the simulator, and in Verilator for the builds of one and two cores.
The Montgomery checker compares ``product * 2^WIDTH mod q`` with
``a * b mod q``. The network checker keeps every flit in flight per source and
output and requires each delivered flit to be the oldest of one of them, and
counts the wait of each head flit as the ``bound`` task does. The
key checker follows each access of a bank to its response and requires zeros
from a read whose access missed. The constant-time checker compares the public
outputs of two copies of a core and a key bank, which ``tb_core_ct`` runs with
the same jobs and key requests and different random secrets.
