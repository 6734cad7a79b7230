Apiary-RNS interface specification
==================================

Apiary-RNS does the residue-number-system arithmetic of a hybrid key switch
for homomorphic encryption: fast base conversion (BCONV), the inner product
with the key-switching key (KSIP) and the subtract-and-scale of ModDown and
rescale (LINCOMB). Every operand and result lives in host memory. Host
software places 64-byte descriptors in submission rings, and the block reads
each job's constant table and data, computes, writes the results and then a
completion record. The transforms between these steps are run elsewhere (by
the NTT engine or by software).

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
   * - ``MACS``
     - 8, 16 (default), 32
     - multiply-accumulate lanes

The ports are those of the engine's top level, with the same names, widths
and meaning (``clk``, ``rst_n``, ``s_axil_*``, ``m_axi_*`` and ``irq``, see
*Apiary-NTT interface specification, Parameters and ports*). The top module is
``apy_rns_top``.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the block leaves reset on the second rising edge of ``clk``
after ``rst_n`` goes high. While in reset every ready and valid output is low
(``RREADY`` and ``BREADY`` included), so no port takes a transfer. Reset
returns every register to its reset value, disables every ring and forgets
every job, table and outstanding manager transaction. The host interconnect
and memory must be reset with the block. There is no sweep after reset: the
AXI4-Lite port takes a transfer in the first cycle after reset, and a ring
can be enabled at once.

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
     - 0x4150_5253
     - identification value
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [5:0] ``MACS``, [19:16] number of rings (8), [27:24] minor version
       (0), [31:28] major version (1)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - reads zero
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

Setting ``ENABLE`` needs ``SIZE`` within 1 to 12 and the ring disabled and
``IDLE``, but no context. Every other register,
field, rule of access, ``IRQ_STATUS`` bit and ring register is as in the
engine.

Rings and completions
---------------------

Submission and completion queues, ``SQ_TAIL``, ``SQ_HEAD``, ``CQ_TAIL`` and
``CQ_HEAD``, the fetch rule, the phase bit, the round-robin service of rings
and the early consumption of completion entries are as in the engine
(*Apiary-NTT interface specification, Rings and completions*). At most four
descriptors, over all rings, wait to start or have their reads in flight.

Jobs start in the order their descriptors were fetched, over all rings, and
end in the same order. Their completion records are written in that order,
each after every host write of its job has had its response. Up to four
completion writes are in flight, and ``CQ_TAIL`` of a ring passes an entry as
in the engine.

.. list-table:: Completion record, 32 bytes
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job tag
   * - 1
     - [7:0] status, [31] phase; [23:8] zero
   * - 2, 3
     - zero
   * - 4
     - cycles from the job's start to its end, 0 for a job that did not start
   * - 5 to 7
     - zero

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - the job ran to its end
   * - 2
     - ``DESC_ERROR``
     - the descriptor was invalid, nothing was read or written
   * - 3
     - ``BUS_ERROR``
     - a host transfer of the job got SLVERR or DECERR
   * - 4
     - ``ABORTED``
     - the ring was aborted before the job ended
   * - 5
     - ``TABLE_ERROR``
     - a word of the table was out of range, no data was read or written

A job starts when it leaves the descriptor queue for the sequencer and ends
when its completion is queued for writing. The sequencer takes up to three
jobs beside the one computing, so a job's cycle count includes its wait
behind them. A ``DESC_ERROR`` job, and one whose ring was aborted before it
started, does not start.

Descriptor
----------

.. list-table:: Descriptor, 64 bytes, little-endian 32-bit words
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job tag, copied to the completion
   * - 1
     - [3:0] ``OP`` (1 BCONV, 2 KSIP, 3 LINCOMB), [4] ``FENCE``, [15:5]
       ``TILES`` = N / 64, [21:16] ``TERMS``, [28:22] ``LIMBS``, [31:29]
       reserved
   * - 2, 3
     - table address
   * - 4, 5
     - group 0 base
   * - 6
     - group 0 limb stride (bytes)
   * - 7
     - group 0 polynomial stride (bytes)
   * - 8 to 11
     - group 1 base, limb stride, polynomial stride
   * - 12 to 15
     - group 2 base, limb stride, polynomial stride

Limb m of polynomial j of a group starts at ``base + j * polynomial stride +
m * limb stride`` and holds N 32-bit words, coefficient c at byte offset 4c.
Strides are unsigned, and address arithmetic is modulo 2^64. ``TERMS`` and ``LIMBS`` mean:

.. list-table::
   :header-rows: 1

   * - ``OP``
     - ``TERMS``
     - ``LIMBS``
     - Reads
     - Writes
   * - BCONV
     - S, source limbs, 1 to 32
     - T, target limbs, 1 to 64
     - x_i as limb i of polynomial 0 of group 0
     - out_j as limb j of polynomial 0 of group 2
   * - KSIP
     - D, digits, 1 to 16
     - E, limbs, 1 to 64
     - digit d_j as polynomial j of group 0, key components b_j and a_j as
       polynomials 2j and 2j + 1 of group 1
     - out0 and out1 as polynomials 0 and 1 of group 2
   * - LINCOMB
     - operands, 1 or 2
     - E, limbs, 1 to 64
     - a and b as polynomials 0 and 1 of group 0
     - out as polynomial 0 of group 2

A descriptor is completed with ``DESC_ERROR``, and nothing of the job is
read or written, when ``OP`` is not 1, 2 or 3, when ``TILES`` is 0 or above
1,024, when ``TERMS`` or ``LIMBS`` is outside the range of its operation, or
when the table address or a base or stride that the operation uses is not a
multiple of 256 bytes. BCONV uses the bases and limb strides of groups 0 and
2, KSIP every field of groups 0, 1 and 2, and LINCOMB the bases and limb
strides of groups 0 and 2 and, with two operands, the polynomial stride of
group 0. Fields that the operation does not use, and reserved bits, are
ignored.

A job's reads and writes must not overlap in host memory, except that an
output tile may overwrite input tiles that only its own unit reads (below).

Arithmetic
----------

Every result word is a reduced sum of products. For an output limb with
modulus p and p' = -p^-1 mod 2^32, and K terms of a 32-bit data word A_k and
a constant or key word B_k, the block forms the exact sum V of the products
A_k * B_k, then

* m = (V mod 2^32) * p' mod 2^32,
* t = (V + m * p) / 2^32, which is exact,
* t is reduced by subtracting 32p, 16p, 8p, 4p, 2p and p in turn, each
  wherever t is at least that much,
* the result is the low 32 bits of t.

With every B_k below p, t is below 33p and the result is
``V * 2^-32 mod p`` in [0, p). Data words may hold any 32-bit value. Table
constants are checked (below). Key words are not, and a key word at or above
p gives the result defined above, which may be p or more.

.. list-table::
   :header-rows: 1

   * - ``OP``
     - Result per output limb and coefficient c
   * - BCONV
     - y_i = x_i[c] * c'_i with K = 1 and modulus q_i, then out_j[c] =
       sum over i < S of y_i * w'_ij with modulus p_j
   * - KSIP
     - out0_m[c] = sum over j < D of d_j,m[c] * b_j,m[c] with modulus p_m,
       and out1_m[c] likewise with a_j,m
   * - LINCOMB
     - out_m[c] = a_m[c] * u'_m + b_m[c] * v'_m with modulus p_m (one
       operand: a_m[c] * u'_m)

The constants are in Montgomery form (x * 2^32 mod p), so with c'_i =
Qhat_i^-1 * 2^32 mod q_i and w'_ij = Qhat_i * 2^32 mod p_j, out_j is
``(x + e * Q) mod p_j`` for some 0 <= e < S, the fast base conversion of x.

Tables
------

A table is a list of 32-byte rows at the table address. It starts with
records of four words, two to a row, in record order: record r is words
4(r mod 2) to 4(r mod 2) + 3 of row r / 2 (rounded down).

.. list-table:: Record
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - modulus p
   * - 1
     - p' = -p^-1 mod 2^32
   * - 2
     - constant 0
   * - 3
     - constant 1

.. list-table:: Table layout
   :header-rows: 1

   * - ``OP``
     - Records
     - Rows
   * - BCONV
     - S source records (q_i, q'_i, c'_i, reserved), then T target records
       (p_j, p'_j, reserved, reserved), then the matrix: for each target j,
       ceil(S / 8) rows holding w'_0j to w'_(S-1)j in order, the rest of the
       last row reserved
     - ceil((S + T) / 2) + T * ceil(S / 8)
   * - KSIP
     - E records (p_m, p'_m, reserved, reserved)
     - ceil(E / 2)
   * - LINCOMB
     - E records (p_m, p'_m, u'_m, v'_m), v'_m reserved with one operand
     - ceil(E / 2)

A table has at most 304 rows. It is read in bursts of up to eight rows
before any data of its job. The job ends with ``TABLE_ERROR``, and none of
its data is read or written, when any of these holds:

* a modulus is even, below 3 or at least 2^31,
* p * p' mod 2^32 is not 2^32 - 1 for a record,
* a constant that is not reserved is at least its modulus (c'_i and q_i,
  u'_m, v'_m and p_m, w'_ij and p_j).

Reserved words, and the unused words of a record's last row when the number
of records is odd, are ignored.

Jobs and host-memory order
--------------------------

Work is cut into units of 64 coefficients (one tile of 256 bytes). The
units of a job run in this order, and each unit reads and writes the tiles
listed, each tile at ``base + j * polynomial stride + m * limb stride + 256 t``
for tile t:

.. list-table::
   :header-rows: 1

   * - ``OP``
     - Units
     - Reads of a unit
     - Writes of a unit, in order
   * - BCONV
     - t = 0 to N / 64 - 1
     - x_i tile t for every i
     - out_j tile t for j = 0 to T - 1
   * - KSIP
     - m = 0 to E - 1, and within it t = 0 to N / 64 - 1
     - d_j,m tile t, b_j,m tile t and a_j,m tile t for every j
     - out0_m tile t, out1_m tile t
   * - LINCOMB
     - m = 0 to E - 1, and within it t = 0 to N / 64 - 1
     - a_m tile t, and b_m tile t with two operands
     - out_m tile t

The writes of a job are issued in this order. A unit's writes are issued only
after its reads have been answered (the last R beat of each received), and
reads of later units may be issued before the writes of earlier ones.

One job computes at a time. The next job's descriptor and table are read
while the current job runs, and its reads start once the current job has
issued its last read. Jobs are not ordered against each other in host
memory unless ``FENCE`` is set: a job with ``FENCE`` issues no data read
until every data write of the jobs before it has had its response. Its table
may still be read earlier, so a job must not read a table that an earlier job
writes.

Host memory traffic
-------------------

The manager port issues INCR bursts of 32-byte beats (``AxSIZE`` = 5) with
``AxCACHE`` = 0b0011, ``AxPROT`` = 0 and ID 0 on both channels, never crossing
a 4 KiB boundary. Data tiles are read and written in bursts of eight beats,
tables in bursts of up to eight beats, descriptors in bursts of two and
completion records in one. At most 16 read bursts and 16 write bursts are
outstanding, of which at most four are descriptor reads and four are
completion writes. A write burst's beats follow its AW without gaps caused by
the block, with ``WSTRB`` all ones, except for the bursts of a stopped job
(below). Every read is issued only into reserved space, so ``RREADY`` is high
except in reset and in the cycles in which a BCONV job writes its first-pass
results back into the block's tile buffer: at most 4S cycles for each BCONV
unit. ``BREADY`` is high outside reset.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - invalid descriptor
     - ``DESC_ERROR``, nothing read or written
   * - table word out of range
     - ``TABLE_ERROR``, no data read or written
   * - SLVERR or DECERR on a table read
     - the table's other bursts complete, ``BUS_ERROR``, no data read or
       written
   * - SLVERR or DECERR on a data or key read, or on the response of a data
       write
     - the job stops (below) and ends ``BUS_ERROR``; its outputs are
       unspecified
   * - SLVERR or DECERR on a descriptor read or completion write
     - as in the engine (*Apiary-NTT interface specification, Errors*)

Data and key words outside their stated range never raise an error.

A stopped job issues no new read or write. Its bursts already issued
complete on the bus: read data is discarded, and a write burst whose AW has
issued finishes with ``WSTRB`` zero on the beats it has not yet sent. Every
write the job issues goes to an address the job would write. The job ends
once all of its bursts have completed, and later jobs then run as usual.

Abort
-----

Writing ``ABORT`` to an enabled ring stops its fetching, sets ``ABORTING``
and stops the ring's jobs as in the engine (*Apiary-NTT interface
specification, Abort*). A job of the ring that has not started ends
``ABORTED`` without reading anything. A running job stops as above and ends
``ABORTED``. A job whose end was reached before the abort completes with its
own status. Jobs of other rings are not affected apart from waiting behind
the stopped job.

Where accesses meet
-------------------

* A descriptor read and an ``ABORT`` of its ring meet as in the engine.
* Of an abort and an error of the same job, the earlier gives the status.
  When the abort's write response comes less than four cycles after the
  error response, the job ends ``ABORTED`` or ``BUS_ERROR``, which one is
  free.
* Completion records are written in job order, but four can be in flight,
  so their writes may reach host memory in any order; ``CQ_TAIL`` passes
  them in entry order as in the engine.
* The reads of a job and the writes of earlier jobs are unordered without
  ``FENCE`` (above).

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero, as in the
engine.

Timing independence
-------------------

A job's cycle count and every address it issues depend only on its
descriptor, the outcome of its table check, the jobs ahead of it and the
timing of the host memory's responses, never on data, key or table words.
