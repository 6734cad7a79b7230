Apiary-Mask interface specification
===================================

Apiary-Mask does the secret-dependent polynomial arithmetic of lattice
signing (transforms, products with a public challenge, sums) on masked data.
Every polynomial in the block is held as two arithmetic shares modulo q, so
that x = x0 + x1 mod q, and no value that depends on a secret is formed from
both shares unless a program asks for it with ``UNMASK``. Host software
places 64-byte descriptors in submission rings, and the block runs each job's
program on its three polynomial slots and writes a completion record.
Fresh masks come from keystream generators keyed from an external entropy
source.

The host port follows the programming model of the NTT engine, so that one
driver serves both. Where this document says that a rule is as in the
engine, the rule is the one of the *Apiary-NTT interface specification*,
section named.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``LANES``
     - 1, 2 (default), 4
     - masked lanes, each taking one coefficient a cycle

The top module is ``apy_msk_top``. Its ports are those of the engine's top
level, with the same names, widths and meaning (``clk``, ``rst_n``,
``s_axil_*``, ``m_axi_*`` and ``irq``, see *Apiary-NTT interface
specification, Parameters and ports*), and the entropy input below.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``entropy_valid``
     - in
     - 1
     - an entropy word is offered
   * - ``entropy_data``
     - in
     - 32
     - the entropy word
   * - ``entropy_ready``
     - out
     - 1
     - the block takes the word in this cycle if ``entropy_valid`` is high

The entropy port is a valid/ready handshake on ``clk``. The source must hold
``entropy_data`` while ``entropy_valid`` is high and not taken. Its words
are expected to be full-entropy random bits; the block does not test them.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` goes high. While in reset every ready and valid output is low
(``RREADY``, ``BREADY`` and ``entropy_ready`` included), so no port takes a
transfer. Reset returns every register to its reset value, disables every
ring, forgets every job and outstanding manager transaction, unkeys the mask
generator and discards entropy words taken but not yet used. The host
interconnect and memory must be reset with the block. The scratchpads are not
cleared, because a job can only read slots it has written. The AXI4-Lite
port takes a transfer in the first cycle after reset, and a ring can be
enabled at once.

Register map
------------

The register map is the engine's (*Apiary-NTT interface specification,
Register map*) with the differences below. There are no contexts and no
cores, so the fields that describe them hold nothing.

.. list-table:: Registers that differ from the engine
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4150_4D4B
     - identification value
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [3:0] ``LANES``, [19:16] number of rings (8), [27:24] minor version
       (1), [31:28] major version (0)
   * - 0x008
     - ``STATUS``
     - RO
     - 0x4
     - [0] ``KEYED``, [1] ``KEY_WAIT``, [2] ``KEYING``
   * - 0x00C
     - ``ERROR``
     - W1C
     - 0
     - reads zero
   * - 0x018
     - ``RELEASE``
     - RW
     - 0
     - writes are ignored, reads zero
   * - 0x01C
     - ``RESEED_INTERVAL``
     - RW
     - 1
     - [7:0] jobs that may use one keying; 0 acts as 1
   * - ring + 0x14
     - ``CONTEXT``
     - RW, configuration
     - 0
     - reads zero; a write to it is accepted or refused like any
       configuration write and changes nothing
   * - 0x300 + 4c
     - ``CORE_STATE[c]``
     - RO
     - 0
     - reads zero

``KEYED`` is high while the generator holds keys that a job may use.
``KEYING`` is high from the start of a keying (see *Masks*) until its
warm-up has ended, including the time spent waiting for entropy words.
``KEY_WAIT`` is high while the current job waits for keys before its first
instruction. Setting ``ENABLE`` needs ``SIZE`` within 1 to 12 and the ring
disabled and ``IDLE``, but no context. Every other register, field, rule of
access, ``IRQ_STATUS`` bit and ring register is as in the engine.

Rings and completions
---------------------

Submission and completion queues, ``SQ_TAIL``, ``SQ_HEAD``, ``CQ_TAIL`` and
``CQ_HEAD``, the fetch rule, the phase bit, the round-robin service of rings
and the early consumption of completion entries are as in the engine
(*Apiary-NTT interface specification, Rings and completions*). Besides the
running job and the next one, at most four descriptors, over all rings, wait
to start or have their reads in flight.

One job runs at a time. Jobs start in the order their descriptors were
fetched, over all rings, and end in the same order. The next job's program
and seeds may be read while a job runs. Completion records are written in job
order, each after every host write of its job has had its response. Up to
four completion writes are in flight, and ``CQ_TAIL`` of a ring passes an
entry as in the engine.

.. list-table:: Descriptor, 64 bytes, little-endian 32-bit words
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job tag, copied to the completion
   * - 1
     - [3:0] log2 N (6 to 12), [11:8] layer count L (equal to log2 N),
       [24:16] program length in instructions (1 to 256)
   * - 2, 3
     - program address, 32-byte aligned
   * - 4
     - q, odd, 3 to 2^31 - 1
   * - 5
     - q' = -q^-1 mod 2^32
   * - 6
     - f, the inverse-transform scale factor, in Montgomery form
   * - 7
     - ``SHARE_OFFSET``, the byte distance from share 0 to share 1 of a
       polynomial in host memory
   * - 8, 9
     - seed address, 32-byte aligned
   * - 10 to 15
     - host buffer bases 0, 1 and 2, two words each

A descriptor whose log2 N is outside 6 to 12, whose layer count differs from
log2 N, whose q is even or below 3 or at least 2^31, whose program length is
0 or above 256, or whose program or seed address is not 32-byte aligned, is
completed at once with ``DESC_ERROR`` and nothing runs. The block does not
check q', f or the seeds.

.. list-table:: Completion record, 32 bytes
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job tag
   * - 1
     - [7:0] status, [15:8] instruction index, [31] phase; [30:16] zero
   * - 2, 3
     - zero
   * - 4
     - cycles from the job's first issued instruction to its end, 0 for a job
       that issued none
   * - 5 to 7
     - zero

The status codes are the engine's: 0 ``OK``, 1 ``ILLEGAL``, 2
``DESC_ERROR``, 3 ``BUS_ERROR`` and 4 ``ABORTED``. The instruction index is
as in the engine. A job that meets both a bus error and an illegal
instruction reports the bus error, whichever came first.

Jobs and programs
-----------------

A job has three polynomial slots s0, s1 and s2. Each slot holds share 0 and
share 1 of N coefficients, every share in [0, q). A public polynomial is one
whose share 1 is zero, so every operation treats every slot alike. In host
memory coefficient i of share 0 of a polynomial at address A is the 32-bit
little-endian word at A + 4i, and that of share 1 is at
A + ``SHARE_OFFSET`` + 4i (modulo 2^64).

The program is a list of 64-bit instructions in host memory, instruction k at
program address + 8k, with the engine's field layout.

.. list-table:: Instruction fields
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - opcode
   * - [9:8]
     - d, destination slot
   * - [11:10]
     - a, first source slot
   * - [13:12]
     - b, second source slot
   * - [15:14]
     - buffer
   * - [17:16]
     - shares, 1 or 2 (``HLOAD`` and ``HSTORE``)
   * - [31:18]
     - ignored
   * - [63:32]
     - byte offset into the buffer

.. list-table:: Instructions, every sum modulo q
   :header-rows: 1

   * - Opcode
     - Mnemonic
     - Share 0
     - Share 1
   * - 0x01
     - ``NTT d``
     - the engine's forward transform of d0
     - the same of d1
   * - 0x02
     - ``INTT d``
     - the engine's inverse transform of d0, scaled by f
     - the same of d1
   * - 0x03
     - ``PMUL d, a, b``
     - d0 = mont(a0, b0') + (mont(a0, b1') + r)
     - d1 = mont(a1, b1') + (mont(a1, b0') - r)
   * - 0x04
     - ``PADD d, a, b``
     - d0 = a0 + b0
     - d1 = a1 + b1
   * - 0x05
     - ``PSUB d, a, b``
     - d0 = a0 - b0
     - d1 = a1 - b1
   * - 0x07
     - ``REFRESH d, a``
     - d0 = a0 + r
     - d1 = a1 - r
   * - 0x08
     - ``UNMASK d, a``
     - d0 = a0 + a1
     - d1 = 0
   * - 0x10
     - ``HLOAD d, buffer, offset, shares``
     - N words from buffer base + offset
     - shares = 2: N words from buffer base + offset + ``SHARE_OFFSET``;
       shares = 1: zero, nothing is read
   * - 0x11
     - ``HSTORE a, buffer, offset, shares``
     - N words to buffer base + offset
     - shares = 2: N words to buffer base + offset + ``SHARE_OFFSET``;
       shares = 1: nothing is written

In ``PMUL`` the second operand is refreshed first: b0' = b0 + r' and
b1' = b1 - r' (mod q). r and r' are masks, a new pair for every
coefficient, given exactly under *Masks*. The transforms, mont(x, y) =
x * y * 2^-32 mod q, the twiddle seeds and the scale factor f are as in the
engine (*Apiary-NTT interface specification, Arithmetic*), and the transform
of a share is the engine's transform of the same N words. So d0 + d1 mod q is
the engine's result on the unmasked operands for every instruction, and
``PMUL d, a, a`` is as safe as any other product. Inputs outside [0, q) give
unspecified results.

An instruction is ``ILLEGAL`` when its opcode is not in the table (the
engine's ``BASEMUL``, ``KLOAD``, ``KSTORE``, ``KEYLOAD`` and ``KEYSTORE``
included), a slot or buffer field it uses is 3, the shares field of an
``HLOAD`` or ``HSTORE`` is 0 or 3, its host address of share 0 (buffer base
+ offset, modulo 2^64) is not 32-byte aligned, or with shares = 2 its address
of share 1 is not, or it reads a slot that no instruction of this job has
written yet. Reading a slot means being ``NTT`` or ``INTT`` (slot d), a
source of ``PMUL``, ``PADD``, ``PSUB``, ``REFRESH`` or ``UNMASK``, or the
slot of an ``HSTORE``. ``HLOAD`` with shares = 1 writes both shares of its
slot. A refused instruction does not run. Instructions before it finish, none
after it run, and the job completes ``ILLEGAL`` with its index.

Instructions take effect in program order. The block overlaps them where no
slot or host buffer is shared, and a sequential reading of the program gives
the result exactly. ``PMUL`` and ``REFRESH`` take masks. At most one of them
runs at a time, and they take their masks in program order. Host buffers of
one job must not overlap one another (either share), the job's program,
seeds or its ring's queues. The block does not check that rule.

Masks
-----

The block has 2 * ``LANES`` mask streams, numbered from 0, and ``LANES``
masked lanes. Lane l owns stream 2l, which gives r, and stream 2l + 1, which
gives r'. In ``PMUL``, ``PADD``, ``PSUB``, ``REFRESH`` and ``UNMASK``,
coefficient i is computed by lane l = (i >> 1) mod ``LANES``, and every lane
takes its coefficients in increasing i. For example at ``LANES`` = 2 lane 0
takes coefficients 0, 1, 4, 5, 8, 9 and so on. Each coefficient of a ``PMUL``
takes one mask from each of its lane's two streams, and each coefficient of a
``REFRESH`` takes one from stream 2l. No other instruction takes masks. A
mask is used once, is never written to a slot and never leaves the block.

Mask n of a stream, n counting the masks taken from it since it was keyed,
is::

    m = floor(x_n * q / 2^64)

where x_n is the stream's n-th 64-bit keystream word and q is the modulus of
the job that takes it. The value is uniform in [0, q) within a statistical
distance of q / 2^64. Note that n counts across jobs that share one keying,
and the modulus is always the taking job's, whatever the job before it used.

Each stream is a Trivium keystream generator (*Trivium Specifications*,
C. De Cannière and B. Preneel, eSTREAM). With the state bits s1 to s288 of
that specification, keying loads (s1, ..., s93) with (K1, ..., K80, 0, ...,
0), (s94, ..., s177) with (IV1, ..., IV80, 0, ..., 0) and (s178, ..., s288)
with (0, ..., 0, 1, 1, 1), and runs the 1,152 initialization rounds without
output. The keystream bits that follow are z1, z2 and so on, and bit k of x_n
(bit 0 the least significant) is z(64n + k + 1).

A keying takes 10 * ``LANES`` entropy words. Stream s takes words 5s to
5s + 4 of the keying, which form the 160-bit value E = sum over w of
word(5s + w) * 2^(32w). Then Kj is bit j - 1 of E and IVj is bit 79 + j of
E, for j = 1 to 80. Entropy words are used in the order the port accepted
them, and every word accepted is used by a keying, except the words not yet
used when a reset comes, which are discarded. The block may take words ahead
of a keying at any time outside reset.

The keys change by these rules:

* A keying starts as soon as the block leaves reset. It ends once its words
  have been taken and its initialization rounds have run.
* A job starts when its first instruction issues. Before that it waits until
  the generator is keyed, with ``KEY_WAIT`` set. Entropy can therefore only
  delay a job's start. A job whose first instruction is ``ILLEGAL`` is
  refused without waiting for keys.
* Let c be the number of jobs that started under the current keys. When a
  job that started ends, the keys are dropped and a new keying starts at once
  if the job's status is not ``OK``, or if c has reached ``RESEED_INTERVAL``
  (read at that moment, 0 counting as 1). Otherwise the next job continues
  every stream where this one left it.
* A job that never started (``DESC_ERROR``, ``ILLEGAL`` at instruction 0,
  ``BUS_ERROR`` on its program or seeds before its first issue, or
  ``ABORTED`` before its first issue, also while waiting for keys) is not
  counted and drops no keys.

Two outcomes are left to timing. A job whose seed read, or a program read
after its first beat, fails may or may not have issued an instruction before
the error, so whether it started, and therefore whether it drops the keys, is
free. Jobs of different rings start in the order their descriptors were
fetched, which follows the round-robin service of rings and the times of the
doorbells, so which masks each of them takes follows that order too.

For example, with ``RESEED_INTERVAL`` = 2, job A (``OK``) and job B (``OK``)
use keying 0, job C (``ABORTED`` in its ``PMUL``) uses keying 1, and job D
uses keying 2, which took entropy words 20 * ``LANES`` to 30 * ``LANES`` - 1.

Host memory traffic
-------------------

The manager port issues INCR bursts of 32-byte beats (``AxSIZE`` = 5) of at
most 16 beats with ``AxCACHE`` = 0b0011, ``AxPROT`` = 0 and ID 0 on both
channels, never crossing a 4 KiB boundary. At most 16 read bursts and 16
write bursts are outstanding, of which at most four are descriptor reads and
at most four are completion writes. Every read is issued only into reserved
space, so ``RREADY`` and ``BREADY`` are high outside reset. A write burst's
beats follow its AW without gaps caused by the block, with ``WSTRB`` all
ones, except for the bursts of a stopped job and those of a later instruction
that a bus error stopped (below).

The block reads descriptors (two beats), programs (the program's beats, in
order of use), seeds (16 beats for every job) and ``HLOAD`` data, and writes
``HSTORE`` data and completion records (one beat). Descriptor, program and
seed reads may be issued before the job starts, and a job that has not
started may still read its program and seeds after its ring is aborted.

The two shares of one transfer never share the bus. An ``HLOAD`` with
shares = 2 issues no AR of share 1 before the last R beat of share 0 has been
received, and an ``HSTORE`` with shares = 2 sends every W beat of share 0
before the first W beat of share 1.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - invalid descriptor
     - ``DESC_ERROR`` completion, nothing runs
   * - illegal instruction
     - the instructions before it finish, ``ILLEGAL`` with its index
   * - SLVERR or DECERR on a program, seed or data transfer
     - as in the engine: the transfer's other bursts complete on the bus, the
       job issues nothing more, drains and ends ``BUS_ERROR``. No later
       instruction issues after the error response, though an address it
       offered in the response's cycle stays offered until it is taken, as
       AXI requires. Write bursts of later instructions that are already on
       the bus finish with ``WSTRB`` zero and ``WDATA`` zero on the beats sent
       after the error response, that is, on every beat first offered after
       the response's cycle. The failing ``HLOAD`` or ``HSTORE`` still issues
       every burst of its transfer, both shares included, and only the beats
       in error are lost, unless the error of an earlier instruction stops
       it. After an error on a program or seed transfer, every instruction of
       the job counts as later
   * - SLVERR or DECERR on a descriptor read or completion write
     - as in the engine
   * - configuration write to an enabled or busy ring
     - ignored, ``CONFIG_ERROR``

Abort
-----

Abort is as in the engine (*Apiary-NTT interface specification, Abort*). A
job of the aborted ring that waits for keys ends there, ``ABORTED``. Read
bursts of a stopped job are drained and their data discarded, and its write
bursts already issued finish with ``WSTRB`` zero and ``WDATA`` zero on their
remaining beats.

Interrupt
---------

As in the engine.

Timing and share separation
---------------------------

A job's cycle count from its first issued instruction to its end, and every
address it issues, depend only on its descriptor, its program and the timing
of host memory, never on share, mask or entropy values. Entropy arrival can
only delay a job's start.

Inside the block, share 0 and share 1 of a polynomial are kept in separate
scratchpads, lanes and registers. A value is formed from both shares only in
``UNMASK``, and in ``PMUL`` only as mont(a0, b1') + r and mont(a1, b0') - r,
each registered before it joins a share. On the paths that carry both shares
in turn (the manager port's data, the DMA's landing and write buffers), no
register, buffer entry or bus holds share 1 of a coefficient as its next
value after share 0 of the same coefficient. This claim ends at the block's
ports: the host interconnect and memory are the integrator's.
