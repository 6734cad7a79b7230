Protocol models
===============

Two Murphi models check the rules that keep the network and the key memory
correct. They were written from the interface specification and from the
architecture's Network and Key memory sections, before and apart from the RTL.
``noc.m`` follows the messages between two initiators and two targets on both
planes. ``keybank.m`` follows one key bank cycle by cycle, with its tag flops,
its single access port and both sweeps. Both are checked exhaustively by
rumur, and ``make model`` runs them through ``dv/murphi/run.sh``.

Each model has a few boolean constants, one per rule of the design that it
relies on. The normal run keeps them all set and must find no error. The
script then clears each rule in turn and expects the run to stop on the
property that the rule protects, so we know that every check can fail and
that every rule is needed.

Network model
-------------

The network model is a message-level model. Every step of every agent is a
separate rule, so any interleaving of their steps is explored and no timing is
assumed. Each initiator sends two requests, each a one-flit read or a two-flit
write to either target, and the choice is made when the request is sent.

.. list-table::
   :header-rows: 1

   * - Agent
     - Behaviour in the model
   * - initiator
     - Sends a request only with network credits for all its flits and with
       room reserved in its response FIFO (two flits for a read, one for a
       write). The two flits of a write follow each other. It takes response
       flits from its FIFO at any time and returns one credit per flit.
   * - request plane output
     - Picks round-robin among inputs whose head flit is for it, only with a
       credit for the target's FIFO. It starts a two-flit packet only when
       both flits are in the input FIFO and stays locked to that input until
       the second flit has gone.
   * - target
     - Takes a read only when its response register is free and it holds two
       response credits, and a write only when both flits are in its FIFO and
       it holds one credit. It answers reads with two flits and writes with
       one.
   * - response plane output
     - Same as the request plane output, towards the initiators.

Every FIFO is two flits deep except the initiators' response FIFOs, which hold
three so that a read and a write can be outstanding together. Credits return
in the same step as the pop.

The model stops with an error when a target or an initiator receives a flit it
does not expect, when a flit arrives out of order for its source and
destination, and when the two flits of a write or of read data are separated
by another flit. Invariants check that every credit counter plus the
occupancy it covers equals the FIFO depth, that a locked output always has the
second flit waiting at its input, that a target holds the credits for the
response it owes, and that the response plane holds no more flits for an
initiator than that initiator has credits for. A state with work left and no
enabled rule is a deadlock, and a liveness property requires that every
request can still be answered from every reachable state.

Key bank model
--------------

The key bank model is a cycle model. One rule is one clock edge, and its
parameters choose what the environment does in that cycle: whether a flit
arrives from the request plane, whether the response plane takes a flit, and
whether a release command starts. The bank has two lines, two initiators,
contexts 1 and 2, a receive FIFO of three flits and a response FIFO of four.
Each initiator sends two requests, each a read or a full-line write of either
line under either context.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Bank action
   * - access
     - One access on the single port: a read, a write (both flits in the
       receive FIFO), a release sweep step or a reset sweep step. A read
       compares the tag flops with the request context while the macro
       reads. A write is accepted when the tag is free or equal to the
       context and sets the tag in the same cycle.
   * - access + 1
     - The macro output is zero-masked by the registered compare result and
       written to the response FIFO as two flits, or the write
       acknowledgement as one. The macro output is valid in this cycle only.
   * - later
     - The response FIFO sends one flit per cycle when the network takes it.

The bank takes a request only when the response FIFO will have room for its
response, counting the responses of the accesses still in the pipeline. The
release sweep visits one line per cycle. A line of another owner is passed
without using the port. A line of the released context needs the port, which
the sweep gets when no request is ready or when it was refused in the cycle
before. A release is accepted only when no sweep runs and no request of that
context is outstanding, and no request of the released context arrives until
its sweep ends. After reset the tags are free, the macro holds power-up
contents and the reset sweep zeroes one line per cycle, with no access until
it ends. Flits may queue in the receive FIFO meanwhile.

The checks follow the line contents in bank order, as the interface
specification states them, next to the modelled tag flops and macro. Every
read must return the line and fault as they stood at its own access, with zeros
whenever the fault is set. A line written under one context, or by an earlier
tenant of a context that has since been released, must never reach a read of
another. Responses must return in request order per initiator, power-up
contents must never be returned, and the tags must always equal the
specification's owners. Neither a request nor a sweep step may be refused
twice in a row. A finished run starts again, so a state that no cycle can
change is reported as a deadlock. The liveness property (every request answered
and every sweep ended) is slow to prove, so it runs on a configuration in which
the second initiator sends one request.

What the models leave out
-------------------------

The network model has no clock. It says nothing about the latency bound of
2 * (inputs - 1) cycles or the eight-cycle key read, and credit return
latency and output registers are not modelled. It has no posted flits
(scratchpad, seed and program writes, notices), no landing credits of the DMA
and no node that is both an initiator and a target. Depths are two and three
flits where the build uses four to 32, and there are four requests in all.

The key bank model has two lines where a bank has 256 and one bank where the
memory has sixteen. The network is reduced to one flit per cycle arriving at
any time and the response plane to taking one flit per cycle at any time. Data
is a token per write, carried whole by both halves of a line. There is one
release per run and no abort, and reset happens only at the start of a run.
Two releases in one run and the full progress check did not fit in five
minutes.

Decisions taken
---------------

The models needed these rules, which the specification and the RTL should
state:

* A sender takes the credits for both flits of a two-flit packet before it
  sends the first. Every FIFO that must hold a whole packet before it moves
  (network inputs and the bank's receive FIFO) is at least two flits deep.
  With one flit of depth the network model deadlocks.
* An initiator reserves response room when it sends a request, two flits for
  a key read and one for a key write, and frees it as it pops the response.
  A core with ``CORE_INIT_RX_DEPTH`` of eight thus has at most four key reads
  outstanding.
* A bank counts the responses of the accesses in its pipeline when it decides
  whether it can take a request. The mask stage cannot stall, because the
  macro output is valid only in the cycle after the read.
* The release sweep takes the port in the cycle after it was refused, and
  passes lines of other owners without the port. A bank's release sweep then
  ends within 512 cycles and a request waits at most one cycle for it.
* A key write of a context must have been performed at its bank before a
  release of that context is accepted. A job's completion must therefore wait
  for the acknowledgement of every key write of the job, including the DMA's
  KEYLOAD writes, so the DMA sends a KEYLOAD notice only after the last
  ``FLIT_KEY_WR_ACK`` of the command, not when the last write leaves it.

Counterexamples and tests
-------------------------

With every rule in place neither model found an error. Each counterexample
below comes from a run with one rule removed, and each is a case for a test of
the RTL.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Counterexample
     - Test
   * - output lock
     - A read from the second initiator reaches the target between the two
       flits of the first initiator's write.
     - Two cores write key lines of one bank at once. The bank's assertion
       that both flits carry one address and context must hold, and a KLOAD
       must return each line whole.
   * - packet starts with both flits queued
     - An output locks to a write whose second flit has not reached the
       input yet.
     - Network assertion that a locked output always sees its input's head
       flit valid, under random credit return.
   * - target response room
     - A target sends both flits of read data, which uses its two response
       credits, then takes a write and holds the acknowledgement with no
       credit to send it.
     - Stall a bank's response path and check that the bank takes no read
       without room for both flits.
   * - initiator reservation
     - An initiator sends reads to both targets, and the four flits of read
       data they owe exceed the three credits of its response FIFO, so part
       of them must wait in the response plane.
     - A core issues KLOAD reads while its key port drains slowly. The core
       must never have more response flits outstanding than its receive FIFO
       holds.
   * - count responses in flight
     - Two reads and a write are taken in three consecutive cycles while the
       response plane takes nothing, and the write acknowledgement overflows
       the four-flit response FIFO.
     - Back-to-back reads and writes to one bank with the response plane
       stalled, checking every response against the model.
   * - release only when quiet
     - A context's key write waits in the receive FIFO while its release
       starts, lands behind the sweep and leaves the line owned by that
       context after the sweep with the old tenant's data.
     - Release a context right after its job with KEYLOAD completes, rebind
       it to a new ring and KLOAD those lines. Every read must return zeros
       with a fault.
   * - sweep every other cycle
     - Two reads of another context keep the port for two cycles in a row
       while the sweep waits for a line of the released context.
     - Release a context while other contexts read the same bank on every
       cycle. The sweep must end within 512 cycles and no read may wait more
       than one cycle for it.
   * - drop a foreign write
     - A write of context 2 replaces a line owned by context 1.
     - Context 2 writes a line of context 1. Its acknowledgement must carry
       a fault and context 1 must read its own data back.

Results
-------

These are the sizes that ran. Every removed-rule run stopped on the property
named in the table above.

.. list-table::
   :header-rows: 1

   * - Run
     - Configuration
     - States
     - Result
   * - ``noc``
     - two requests per initiator, liveness on
     - 392,755
     - no error
   * - ``keybank``
     - two requests per initiator, liveness off
     - 1,099,733
     - no error
   * - ``keybank_progress``
     - two and one requests, liveness on
     - 77,512
     - no error
