Apiary-NTT interface specification
==================================

Apiary-NTT runs short programs of negacyclic number-theoretic transforms and
pointwise arithmetic for many tenants at once. Host software places 64-byte
descriptors in submission rings in its own memory and rings a doorbell. The
block fetches each descriptor, runs its job on one of its cores and writes a
32-byte completion record into the ring's completion queue. Everything the
block reads or writes in host memory goes through one AXI4 manager port, and
software sees 32-bit registers through one AXI4-Lite port. This document
specifies what is visible at those ports. It is the reference for the
transaction-level model and the testbench.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``CORES``
     - 1, 2, 4, 8 (default), 16
     - number of cores
   * - ``LANES``
     - 2, 4 (default), 8
     - butterfly lanes per core

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset
   * - ``s_axil_*``
     - subordinate
     - 12-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR, R with AWPROT and ARPROT)
   * - ``m_axi_*``
     - manager
     - 64-bit address, 256-bit data, 4-bit ID
     - AXI4 host-memory port (AW with LEN, SIZE, BURST, CACHE, PROT; W with
       STRB and LAST; B; AR; R with LAST)
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled interrupt status bit is set

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` goes high. While in reset every ready and valid output is low.
Reset returns every register to the value given in the register tables,
disables every ring, empties every core and clears every key tag to free.

Leaving reset, the key memory zeroizes all of its lines, which takes 256
cycles. ``STATUS.RESET_SWEEP_BUSY`` is high meanwhile and no job is dispatched
until it ends. Registers can be written during the sweep, and a ring can be
enabled and its doorbell rung. Descriptors may be fetched during the sweep. The AXI4-Lite port accepts a transfer in the
first cycle after reset.

Outstanding manager transactions are forgotten at reset. The host interconnect
and memory must be reset together with the block, because a response that
arrives after reset for a transaction issued before it is not expected.

Register map
------------

Registers are 32 bits wide. Writes are whole words and ``WSTRB`` is ignored.
Every access gets an OKAY response. Reads of unmapped addresses return zero
and writes to them are ignored. Fields not listed read as zero. The port takes
one write and one read at a time.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4150_4E54
     - identification value
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [4:0] ``CORES``, [11:8] ``LANES``, [19:16] number of rings (8),
       [27:24] minor version (0), [31:28] major version (1)
   * - 0x008
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``RESET_SWEEP_BUSY``, [1] ``RELEASE_BUSY``
   * - 0x00C
     - ``ERROR``
     - W1C
     - 0
     - [0] ``RELEASE_REFUSED``
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [7:0] completion written on ring r, [15:8] ring r stopped in error
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same layout as ``IRQ_STATUS``
   * - 0x018
     - ``RELEASE``
     - RW
     - 0
     - [7:0] context; a write is a release command (see Key memory), a read
       returns the context of the last accepted command
   * - 0x300 + 4c
     - ``CORE_STATE[c]``
     - RO
     - 0
     - [0] current job valid, [3:1] its ring, [4] pending job valid, [7:5] its
       ring, [15:8] current context, [23:16] pending context; the fields of an
       absent job read as zero

Ring r (0 to 7) has sixteen words at 0x100 + 0x40 * r.

.. list-table:: Ring registers, offset from the ring's base
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``SQ_BASE_LO``
     - RW, configuration
     - 0
     - submission queue base [31:6]; bits [5:0] read as zero
   * - 0x04
     - ``SQ_BASE_HI``
     - RW, configuration
     - 0
     - submission queue base [63:32]
   * - 0x08
     - ``CQ_BASE_LO``
     - RW, configuration
     - 0
     - completion queue base [31:5]; bits [4:0] read as zero
   * - 0x0C
     - ``CQ_BASE_HI``
     - RW, configuration
     - 0
     - completion queue base [63:32]
   * - 0x10
     - ``SIZE``
     - RW, configuration
     - 0
     - [3:0] log2 of the number of entries of both queues, 1 to 12
   * - 0x14
     - ``CONTEXT``
     - RW, configuration
     - 0
     - [7:0] context the ring's jobs run under, 1 to 255
   * - 0x18
     - ``CONTROL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``ABORT`` (write 1 to abort, reads 0)
   * - 0x1C
     - ``STATUS``
     - RO, bit 3 W1C
     - 0x2
     - [0] ``ENABLED``, [1] ``IDLE``, [2] ``ERROR``, [3] ``CONFIG_ERROR``,
       [4] ``ABORTING``
   * - 0x20
     - ``SQ_TAIL``
     - RW
     - 0
     - [15:0] descriptors written by the host, a free-running count
   * - 0x24
     - ``SQ_HEAD``
     - RO
     - 0
     - [15:0] descriptors fetched by the block, a free-running count
   * - 0x28
     - ``CQ_TAIL``
     - RO
     - 0
     - [15:0] completions written by the block, a free-running count
   * - 0x2C
     - ``CQ_HEAD``
     - RW
     - 0
     - [15:0] completions consumed by the host, a free-running count

A write to a configuration register, or a write that sets ``ENABLE``, is
accepted only while the ring is disabled and ``IDLE``. ``IDLE`` means that no
descriptor read of the ring is being prepared or in flight and every
descriptor fetched from the ring has had its completion written. A refused
write changes nothing and sets ``CONFIG_ERROR``. Setting ``ENABLE`` is also
refused when ``SIZE`` is outside 1 to 12 or ``CONTEXT`` is zero. Because a
fetched job keeps the ring's context until its completion is written, a ring
can never be rebound under a job that was fetched from it.

Setting ``ENABLE`` clears ``SQ_TAIL``, ``SQ_HEAD``, ``CQ_TAIL``, ``CQ_HEAD`` and
``ERROR``. Writing ``ENABLE`` as one to a ring that is already enabled has no
effect. Writes to read-only registers and fields are ignored, and
``CORE_STATE`` of a core at or above ``CORES`` reads as zero. Clearing
``ENABLE`` stops fetching. Up to four descriptor reads that the block had
already chosen, each of a descriptor that the fetch rule allowed before the
clear, may still issue their AR after the clear's write response. Every
descriptor read of the ring that issues counts as fetched unless its response
has an error. Jobs already fetched run to the end and their completions are
written, after which the ring is ``IDLE``.

Rings and completions
---------------------

Both queues of a ring have 2^SIZE entries. Entry i of the submission queue is
the descriptor at ``SQ_BASE + 64 * (i mod 2^SIZE)``, entry i of the completion
queue the record at ``CQ_BASE + 32 * (i mod 2^SIZE)``. The host writes
descriptors and then ``SQ_TAIL``. It must keep ``SQ_TAIL - SQ_HEAD`` at most
2^SIZE and must not rewrite a descriptor that has not been fetched.

A descriptor counts as fetched, and ``SQ_HEAD`` increments, once its data
has arrived in the block. With F = ``SQ_HEAD`` plus the ring's descriptor
reads in flight, the block reads descriptor F of an enabled ring that is
neither aborting nor in error only while

* ``SQ_TAIL != F``, and
* the jobs fetched or being fetched and not yet consumed by the host
  (``F - CQ_HEAD``) are fewer than 2^SIZE.

All pointer arithmetic is modulo 2^16. The host may consume an entry as soon
as its phase bit is new, before its write has been answered, so ``CQ_HEAD``
can run ahead of ``CQ_TAIL``. That is legal, and the rule above still holds
because ``CQ_HEAD`` never passes F. Every fetched job therefore has a
completion entry reserved, and a ring whose
host stops consuming completions only stops its own fetching. Rings with
descriptors to fetch are served round-robin, one descriptor per turn, and
descriptors are fetched ahead of free cores. At most four descriptors, over
all rings, wait for a core or have their reads in flight.

Each fetched descriptor gets exactly one completion record. The completion
entries of one ring are assigned in the order its jobs finish, which may
differ from the order of submission. A job's completion is written only after
every host write of the job has had its response. Up to four completion
writes, over all rings, are in flight at once, so the records of one ring may
land in host memory out of entry order. ``CQ_TAIL`` passes entry i once the
record's write response has arrived and ``CQ_TAIL`` has passed entry i - 1,
whether the response is OKAY or not. ``IRQ_STATUS`` completion bit r is set
as it passes an entry whose response is OKAY. The delays from a write of
``SQ_TAIL`` to the descriptor's AR and from a B response to ``CQ_TAIL`` and
``IRQ_STATUS`` have no stated bound.

The phase bit of the record written for completion count i is 1 when
``(i >> SIZE)`` is even and 0 when it is odd. The host clears the queue before
enabling the ring and treats an entry as new when its phase bit differs from
what it last saw there. It reads entries in order and stops at the first one
that is not new, because a later entry can turn new first. For example, entry
5 can show its new phase bit while entry 4 still shows the old one, and
``CQ_TAIL`` stays at 4 until the write of entry 4 has been answered.

.. list-table:: Descriptor, 64 bytes, little-endian 32-bit words
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job tag, copied to the completion
   * - 1
     - [3:0] log2 N (6 to 12), [11:8] layer count L, [24:16] program length in
       instructions (1 to 256)
   * - 2, 3
     - program address, 32-byte aligned
   * - 4
     - q, odd, 3 to 2^31 - 1
   * - 5
     - q' = -q^-1 mod 2^32
   * - 6
     - f, the inverse-transform scale factor, in Montgomery form
   * - 7
     - reserved
   * - 8, 9
     - seed address, 32-byte aligned
   * - 10, 11
     - host buffer 0 base
   * - 12, 13
     - host buffer 1 base
   * - 14, 15
     - host buffer 2 base

A descriptor whose log2 N is outside 6 to 12, whose layer count is neither
log2 N nor log2 N - 1, whose q is even or below 3 or at least 2^31, whose
program length is 0 or above 256, or whose program or seed address is not
32-byte aligned, is completed at once with ``DESC_ERROR`` and nothing runs.
The block does not check q', f or the seeds.

.. list-table:: Completion record, 32 bytes
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job tag
   * - 1
     - [7:0] status, [15:8] instruction index, [23:16] core, [31] phase
   * - 2
     - [15:0] key fault count, saturating
   * - 3
     - [11:0] first faulting key line, [31] valid
   * - 4
     - cycles from the job becoming current on its core to its end
   * - 5 to 7
     - zero

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - the program ran to its end
   * - 1
     - ``ILLEGAL``
     - an instruction was refused before it issued; the instruction index
       names it
   * - 2
     - ``DESC_ERROR``
     - the descriptor was invalid and nothing ran
   * - 3
     - ``BUS_ERROR``
     - a host transfer of the job got SLVERR or DECERR; the instruction index
       names the instruction, or is 0 for a program or seed transfer. Where
       transfers of several instructions fail, it names one of them, and
       which one depends on when their responses return
   * - 4
     - ``ABORTED``
     - the ring was aborted before the job ended

A job that meets both a bus error and an illegal instruction reports the bus
error, whichever came first. The instruction index of an ``OK`` or
``DESC_ERROR`` completion is 0, and so is its cycle count for ``DESC_ERROR``.
The core field is the core that ran the job (0 for ``DESC_ERROR``). The fault
fields count the job's key accesses that met a foreign or free tag, in every
instruction that ran.

Jobs and programs
-----------------

A job has three polynomial slots s0, s1 and s2, each holding N coefficients in
[0, q), and three host buffers given by the descriptor. Its program is a list
of 64-bit instructions in host memory, stored little-endian, instruction k at
``program address + 8 * k``.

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
   * - [27:16]
     - key line
   * - [31:28]
     - ignored
   * - [63:32]
     - byte offset into the buffer

.. list-table:: Instructions
   :header-rows: 1

   * - Opcode
     - Mnemonic
     - Effect
   * - 0x01
     - ``NTT d``
     - forward transform of slot d in place
   * - 0x02
     - ``INTT d``
     - inverse transform of slot d in place, then scale by f
   * - 0x03
     - ``PMUL d, a, b``
     - d[i] = mont(a[i], b[i])
   * - 0x04
     - ``PADD d, a, b``
     - d[i] = a[i] + b[i] mod q
   * - 0x05
     - ``PSUB d, a, b``
     - d[i] = a[i] - b[i] mod q
   * - 0x06
     - ``BASEMUL d, a, b``
     - degree-2 base multiplication, d differs from a and b
   * - 0x10
     - ``HLOAD d, buffer, offset``
     - slot d from N words at buffer base + offset
   * - 0x11
     - ``HSTORE a, buffer, offset``
     - slot a to N words at buffer base + offset
   * - 0x12
     - ``KLOAD d, line``
     - slot d from key lines line to line + N/16 - 1
   * - 0x13
     - ``KSTORE a, line``
     - slot a to key lines line to line + N/16 - 1
   * - 0x14
     - ``KEYLOAD line, buffer, offset``
     - key lines line to line + N/16 - 1 from host memory
   * - 0x15
     - ``KEYSTORE line, buffer, offset``
     - key lines line to line + N/16 - 1 to host memory

Coefficient i of a polynomial in host memory is the 32-bit little-endian word
at byte 4i. Key line l + k of a key instruction holds coefficients 16k to
16k + 15, the line's byte 4e being coefficient 16k + e. ``KEYLOAD`` and
``KEYSTORE`` move the same bytes between host memory and key lines without a
slot. Fields an instruction does not use are ignored.

An instruction is ``ILLEGAL`` when its opcode is not in the table, a slot or
buffer field it uses is 3, its key range passes line 4,095, its host address
(buffer base + offset, modulo 2^64) is not 32-byte aligned for ``HLOAD`` and
``HSTORE`` or not 64-byte aligned for ``KEYLOAD`` and ``KEYSTORE``, it is a
``BASEMUL`` with L = log2 N or with d equal to a or b, or it reads a slot that
no instruction of this job has written yet. Reading a slot means being
``NTT``, ``INTT`` (slot d), a pointwise or ``BASEMUL`` source, ``HSTORE`` or
``KSTORE``. A refused instruction does not run. Instructions before it finish,
none after it run, and the job completes ``ILLEGAL`` with its index.

Instructions take effect in program order. The block overlaps them where no
slot, host buffer or key memory is shared, and a sequential reading of the
program gives the result exactly. Host buffers of one job must not overlap one
another, the job's program, seeds or its ring's queues. Two jobs that run at
the same time must not write host memory that the other reads or writes. The
block does not check either rule.

Arithmetic
----------

All arithmetic is modulo the job's q with R = 2^32. ``mont(x, y)`` is
x * y * R^-1 mod q, a value in [0, q). Coefficients held in slots and host
buffers are ordinary residues. Twiddle factors, f and the seeds are in
Montgomery form (x * R mod q). Inputs outside [0, q) give unspecified results.

The layer count L selects a table of 2^L twiddles, zeta[k] = psi^brv_L(k) * R
mod q, where brv_L reverses the low L bits and psi is a primitive 2^(L+1)-th
root of unity chosen by the host. The host does not send the table. It sends
two seed tables A and B of 64 entries each, 512 bytes at the seed address: A
in bytes 0 to 255 and B in bytes 256 to 511, entry e at byte 4e of its table.
With h = floor(L/2) and l = L - h, entry k of the table is
``zeta[k] = mont(A[k mod 2^l], B[k >> l])``, so the host fills
A[x] = psi^(2^h * brv_l(x)) * R mod q and B[y] = psi^brv_h(y) * R mod q.
The block fetches the 512 bytes for every job.

``NTT d`` runs L layers of Cooley-Tukey butterflies on x = slot d. Layer j (0
to L - 1) has m = 2^j groups of stride t = N / (2m). For group g, with
w = zeta[m + g], and every index i from 2gt to 2gt + t - 1::

    u = x[i], v = mont(w, x[i + t])
    x[i] = u + v mod q, x[i + t] = u - v mod q

With L = log2 N this is the negacyclic transform, the result held in
bit-reversed order: x[brv(i)] = sum over k of a[k] * psi^(k(2i+1)).

``INTT d`` runs L layers of Gentleman-Sande butterflies, layer j from L - 1
down to 0, with the same m and t, and w = q - zeta[2m - 1 - g]::

    u = x[i], v = x[i + t]
    x[i] = u + v mod q, x[i + t] = mont(u - v mod q, w)

and then x[i] = mont(x[i], f) for every i. With f = 2^-L * R mod q, ``INTT``
undoes ``NTT`` (for a complete transform, 2^-L = N^-1). After a ``PMUL`` or ``BASEMUL``, whose products carry R^-1,
f = N^-1 * R^2 mod q gives the plain product.

``BASEMUL d, a, b`` follows an incomplete transform (L = log2 N - 1). For each
pair p from 0 to N/2 - 1, with z = zeta[2^(L-1) + (p >> 1)] for even p and
q - zeta[2^(L-1) + (p >> 1)] for odd p::

    d[2p]     = mont(a[2p], b[2p]) + mont(mont(a[2p+1], b[2p+1]), z) mod q
    d[2p + 1] = mont(a[2p], b[2p+1]) + mont(a[2p+1], b[2p]) mod q

Key memory
----------

The key memory holds 4,096 lines of 64 bytes. Every line has an owner tag, a
context from 1 to 255 or 0 for free. A job's key instructions carry the
context of its ring, bound when the job starts running and unchanged until it
ends. Software never chooses the context of a job.

* A read of a line whose tag differs from the job's context, including a free
  line, returns zeros and counts one fault. Its timing is the same as that of
  a matching read.
* A write to a line that is free or owned by the job's context stores the line
  and sets the tag to that context. A write to a line owned by another context
  is dropped and counts one fault.
* A fault does not stop the job. The completion gives the job's fault count
  and its first faulting line, which is the lowest-numbered faulting line of
  the earliest instruction, in program order, that had a fault.

Lines are only ever written whole, so a line changes owner only by being
overwritten. After reset every line is zero and free.

Releasing context c is a write of c to ``RELEASE``. The command is refused,
with ``ERROR.RELEASE_REFUSED`` set and nothing else changed, when c is 0, when
c is in any ring's ``CONTEXT`` register, when a fetched job of c has not had
its completion written, or when a reset or release sweep is running.
Otherwise ``STATUS.RELEASE_BUSY`` rises, every line tagged c is set to zero and
free, and then the bit falls. A job of context c is not dispatched while the
sweep runs, so a ring rebound to c during the sweep waits for it.

Where accesses meet
-------------------

* Two accesses to one key line take effect one after the other, in the order
  in which they reach the line's bank. Each read returns the line and tag
  check as they stood at its own turn, never a mix of two states. A sweep
  step on a line is one such access. Their order between different cores,
  or between a core and the DMA, is free.
* Within one job, key instructions take effect in program order, because the
  key memory is one resource of the job's scoreboard.
* Two jobs of one context that write the same key lines at the same time
  leave one of the two lines, whole, in each line. Which one is free.
* A read of a line while a release sweep clears it returns either the old
  line (when the job's context matches the old tag) or zeros with a fault.
  Because a released context is bound to no ring and has no job, only a job
  of another context can meet the sweep, and it gets zeros with a fault
  either way.
* Completion entries of one ring are assigned in the order its jobs finish,
  and ``CQ_TAIL`` passes them in entry order. The order in which their writes
  reach host memory is free, and so is the order among rings.
* A descriptor read of a ring and a write of ``ABORT`` to it meet on
  ``SQ_HEAD``. A read whose last R beat is handshaken in or after the cycle
  of the register write's B handshake is never counted. One whose last beat
  came earlier is either counted or not. Which one is free, because the data
  passes into the block behind older control responses. A descriptor counted
  this way completes ``ABORTED`` (``DESC_ERROR`` if it is invalid) like the
  ring's other jobs that had not ended, and so does one counted or handed to
  a core in the cycle of the abort. In every case ``SQ_HEAD`` counts exactly
  the descriptors that get a completion.
* An ``IRQ_STATUS`` bit set by an event in the same cycle as a write of one
  clears it stays set.

Host memory traffic
-------------------

The manager port issues INCR bursts of 32-byte beats (``AxSIZE`` = 5), at most
16 beats, never crossing a 4 KiB boundary, with ``AxCACHE`` = 0b0011 and
``AxPROT`` = 0. Up to 16 bursts are outstanding, each with its own ID. Read
data may be interleaved between IDs and write responses may return in any
order. ``RREADY`` and ``BREADY`` are held high. A write burst's first beat is
offered in the first or second cycle after its AW handshake, unless beats of
earlier bursts still wait for ``WREADY``, and its other beats follow without
gaps caused by the block. ``WSTRB`` is all ones, except for the bursts of an
aborted job and those of a later instruction that a bus error stopped
(below).

The block reads descriptors (two beats), programs (the program's beats,
in order of use, possibly in several bursts), seeds (16 beats for every job),
and buffers for ``HLOAD`` and ``KEYLOAD``. It writes buffers for ``HSTORE``
and ``KEYSTORE`` and completion records (one beat). Descriptor, program and
seed reads may be issued before the job starts, and a job that has not
started may still read its program and seeds after its ring is aborted. Of
the 16 outstanding bursts, at most four are descriptor reads and at most four
are completion writes.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - key read with a foreign or free tag
     - zeros, same latency, fault counted, job continues
   * - key write with a foreign tag
     - dropped, fault counted, job continues
   * - illegal instruction
     - job stops after the instructions before it finish, ``ILLEGAL``
   * - invalid descriptor
     - ``DESC_ERROR`` completion, nothing runs
   * - SLVERR or DECERR on a program, seed or buffer transfer
     - the transfer's other bursts complete on the bus, the job issues nothing
       more, drains and ends ``BUS_ERROR``. No later instruction issues after
       the error response, though an address it offered in the response's
       cycle stays offered until it is taken, as AXI requires. Write bursts of
       later instructions that are already on the bus finish with ``WSTRB``
       zero on every beat first offered from the second cycle after the error
       response. A store (``HSTORE``, ``KEYSTORE``) still issues
       every burst of its transfer, and only the beats in error are lost.
       Each line of a ``KEYLOAD`` that met the error is either written and
       owned by the job's context or left as it was, and the completion's
       fault fields are then free
   * - SLVERR or DECERR on a descriptor read
     - the descriptor does not count as fetched (``SQ_HEAD`` stays), and
       neither does any later descriptor of the ring whose read was in
       flight. The ring stops fetching and sets ``ERROR`` and ``IRQ_STATUS``
       error bit r. Its fetched jobs still run and their completions are
       written
   * - SLVERR or DECERR on a completion write
     - the completion counts as written (``CQ_TAIL`` advances), and so do the
       ring's other completion writes in flight. The ring stops fetching and
       sets ``ERROR`` and ``IRQ_STATUS`` error bit r. A descriptor read of the
       ring in flight at that time may or may not count as fetched, and one
       that counts runs and completes as usual
   * - configuration write to an enabled or busy ring
     - ignored, ``CONFIG_ERROR``
   * - release refused
     - ignored, ``RELEASE_REFUSED``

Every SLVERR or DECERR on a descriptor read or completion write sets
``ERROR`` and the ring's error bit, also on a read that would not have
counted anyway. Up to four descriptor reads that the block had already
chosen, each of a descriptor that the fetch rule allowed before the error,
may still issue their AR after the error response, and the rules above for
reads in flight at the error apply to them. A failing completion write
increments ``CQ_TAIL`` and sets ``ERROR`` and the error bit in the same cycle.
Its entry holds either the old record or the new one, which is free, while
later entries of the ring can turn new. Once ``ERROR`` is set the host should
wait for ``IDLE`` and take ``CQ_TAIL`` as the end of the written entries. It
then reads every entry below it, accepting that the entry of a failed write
may be stale.

Abort
-----

Writing ``ABORT`` to an enabled ring stops its fetching and sets ``ABORTING``.
The ``ENABLE`` bit of the same write is ignored, and so is ``ABORT`` written to
a disabled ring and a clear of ``ENABLE`` while ``ABORTING``. Descriptor reads
in flight when the abort arrives are waited for, dropped and not counted,
apart from the race described under Where accesses meet. Up to four
descriptor reads that the block had already chosen, each of a descriptor that
the fetch rule allowed before the abort, may still issue their AR after the
abort's write response, and they are dropped and not counted too.
Completion writes in flight finish and count. The ring's jobs that have not
started end ``ABORTED`` without running, except that an invalid descriptor
still completes ``DESC_ERROR``. Its running jobs stop issuing, their DMA and
key traffic drains, and they end ``ABORTED``. A job that a bus error has
stopped and that is still draining when the abort arrives ends ``ABORTED``.
Read bursts of an aborted job are drained and their data discarded. Write
bursts already issued finish with ``WSTRB`` zero on their remaining beats.
A job whose end was already reached when the abort arrived completes with its
own status. Every fetched job still gets exactly one completion. When the last
one is written, ``ENABLE`` and ``ABORTING`` clear and the ring is ``IDLE``.
They clear one cycle after ``IDLE`` is set, so one read of ``STATUS`` can show
``IDLE`` with ``ENABLED`` and ``ABORTING`` still set. The host waits for
``ABORTING`` to read 0.
Jobs of other rings, on the same cores or not, are not affected.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. Status bits are
set by the events in the register table and cleared by writing one.

Timing and isolation
--------------------

A job's cycle count and every address it issues depend only on its
descriptor's public fields (N, L, q, program and addresses), its program, its
key line numbers and the timing of other traffic, never on coefficient, seed
or key values. Key faults change no timing. A job sees key data only through
its own key instructions, which carry its own context.

Inside the block, a flit at the head of a network input is passed by at most
one packet of each other input of its plane. It therefore waits at most
2 * (inputs - 1) cycles in which its output holds at least two credits, which is 16
cycles on the request plane (the cores and the DMA) and 46 on the response
plane (the key banks and the cores' target ports) at eight cores. Cycles in
which the output holds fewer credits do not count, because they depend on how
fast the receiver pops.
