Apiary-RNS architecture
=======================

Apiary-RNS is a block of its own beside the NTT engine, with its own register
port, manager port and interrupt. What is seen at its ports is in the
*Apiary-RNS interface specification*. This document describes how the block
is built, for the people who work on its RTL.

::

        AXI4-Lite                                      AXI4 256-bit manager
            |                                                   |
   +--------v--------+  descriptors, completions  +-------------v------------+
   | host registers  |<-------------------------->|  DMA: reads, one ID,     |
   | control: rings, |--- table reads ----------->|  writes, one ID, 16 each |
   | jobs, sequencer |--- data reads ------------>+--+-------+-------+----^--+
   |                 |--- write requests -------->   |tables |tiles  |keys| output
   +--------+--------+                     +--------v-+ +----v---+ +-v----+ | blocks
            |  block operations            | table    | | tile   | | key  | |
            +----------------------------->| store    | | buffer | | FIFO | |
                                           +----+-----+ +---+----+ +--+---+ |
                                                |           |         |     |
                                           +----v-----------v---------v--+  |
                                           | MAC array (MACS lanes),     |--+
                                           | output buffer               |
                                           +-----------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - host registers
     - ``apy_host_regs``
     - the engine's register file, built with the block's ID and CONFIG and
       without contexts
   * - control
     - ``apy_rns_ctrl``
     - the engine's ring engine (``apy_dispatch_ring``), descriptor check,
       the job queue, the sequencer that walks a job's units and sends the
       three streams, job ends and completions
   * - DMA
     - ``apy_rns_dma``
     - AXI4 manager: descriptor reads and completion writes for the ring
       engine, table reads, data reads, write bursts, landing of every read
       beat, stops and drains
   * - table store
     - ``apy_rns_table``
     - two table slots and the check of each table
   * - tile buffer
     - ``apy_rns_tile``
     - ring of 64 blocks of 64 words on one-read one-write register files
   * - key FIFO
     - ``apy_rns_keyfifo``
     - key tiles in the order the lanes use them
   * - MAC array
     - ``apy_rns_mac``
     - block operations: operand and room checks, the ``MACS`` lanes
       (``apy_rns_lane``), write-back and results
   * - output buffer
     - ``apy_rns_obuf``
     - finished output blocks until their write bursts have taken them

Jobs and streams
----------------

The control unit fetches descriptors through the ring engine into a queue of
four, checks each one and starts them in order. A started job first gets a
free table slot, and its table is read into that slot in bursts of eight
rows and checked. The sequencer then walks the job's units (see *Jobs and
host-memory order* in the interface specification) and sends three
decoupled streams:

* read requests to the DMA, one per tile, each only when its landing space is
  reserved,
* block operations to the MAC array,
* write requests to the DMA, one per output block, each only once every read
  of its unit has been answered.

A block operation computes 64 results from K terms, term k reading tile block
``block + k`` of the ring. Its B words come from the job's table record,
from a row of the BCONV matrix, or from the key FIFO. Its results go back
into the tile buffer (BCONV first pass) or to the output buffer.

.. list-table:: Block operations of one unit
   :header-rows: 1

   * - ``OP``
     - Operations
   * - BCONV
     - for i < S: K = 1, term block i, B from record i (c'_i), modulus
       record i, written back over block i; then for j < T: K = S, B from
       matrix rows of target j, modulus record S + j, to the output buffer,
       the last one releasing the S blocks
   * - KSIP
     - K = D over the D digit blocks, B from the key FIFO (b_0 to
       b_(D-1)), modulus record m; then the same with a_0 to a_(D-1),
       releasing the blocks
   * - LINCOMB
     - K = 1 or 2 over the operand blocks, B from record m (u'_m, v'_m),
       modulus record m, releasing the blocks

A BCONV unit's second pass may read its blocks only after their first-pass
results are back in the tile buffer. The sequencer can place the first pass
of the next unit before the second pass of this one, so that the write-back
latency is hidden.

An output tile may overwrite the unit's own input tiles, and AXI orders a
read before a later write only when the write waits for the read's response.
The read walker therefore marks the last read of each unit, and the DMA
reports ``dma_ctrl_unit_answered`` when that read's last R beat has been
taken, or when it has drained. The write walker counts these answers and the
units of the write stream, which follow the same walk order across jobs, and
takes a unit's write requests only once the unit is answered. For BCONV and
LINCOMB this costs nothing, because every output reads all of its unit's
blocks. A KSIP unit's first output (``out0``) needs only its d and b tiles,
so its block waits in the output buffer until the a tiles are in, while the
lanes go on with the next operation.

Every job that reaches its unit walk ends its operation stream and its write
stream with an end marker. The MAC array reports a job done when the
marker leaves the lanes, and this frees the job's table slot. The DMA reports
a job's writes done when its marker is reached, every write before it has
had its response and no data error of the job is still to be reported.

Up to four jobs are in flight, named by a two-bit job index in every request
and operation. Two of them at most hold table slots.

Reservations and landing
------------------------

Read data returns in request order on one ID, so tiles and key tiles land in
the order they were requested.

.. list-table::
   :header-rows: 1

   * - Space
     - Reserved by
     - Freed by
   * - table slot
     - control, before the first table read of a job
     - the MAC array's job done, or the control unit for a job that sends
       no operation
   * - tile blocks
     - control, in ring order, before the unit's reads
     - the MAC array, once the releasing operation has read them
       (``mac_ctrl_tiles_freed`` gives the count)
   * - key tiles
     - control, before each key read
     - the MAC array, once a term has read its key tile
       (``mac_ctrl_key_freed``)
   * - output blocks
     - the MAC array, when an operation to the output buffer enters
     - the output buffer, once the DMA pops the block
       (``obuf_mac_freed``)

The DMA registers each accepted R beat and presents it on its landing port
in the next cycle. A landing beat with ``last`` set completes its tile
(``dma_mac_tile_landed`` or ``dma_mac_key_landed`` in the same cycle), and
the MAC array may read the tile from the next cycle on. A read request of a
stopped job is not issued on the bus: the DMA lands it as one beat with
``write`` low and ``last`` high, in order behind the bursts before it, so
its operations still find their operands landed.

The tile buffer has one write port. The BCONV write-back has priority over
landing, because the lanes never stall. The MAC array raises
``mac_dma_rhold`` in the cycle before each write-back cycle, and the DMA holds
``RREADY`` low in that cycle, so no landing beat meets a write-back. Tile
buffer rows hold ``max(MACS, 16)`` words, so a block is written back in at
most four cycles.

The lanes
---------

Lane l of ``MACS`` takes coefficients l, l + ``MACS``, l + 2 ``MACS`` and so
on, and keeps one accumulator of 68 bits for each, so a block operation takes
64 K / ``MACS`` lane cycles, term by term and within a term coefficient
group by coefficient group. A lane multiplies 32 by 32 bits from the
engine's partial products (``apy_mul_half``), carry-save compressors
(``apy_csa``, ``apy_csa_tree``) and carry-select adders (``apy_csel_add``),
accumulates exactly, and reduces once per output as the interface
specification defines. The latency is the same for every operation, and an
operation enters only with its operands landed and room for its results
reserved, so the lanes never stall.

The lanes hold no modulus of their own. The MAC array keeps one pipeline of
p and p' beside the result tags, which an output enters one cycle after its
last term (lane stage 2) and moves along with it. Each lane reads p' from
stage 3 and p from stages 5 and 7 to 12, where its reduction uses them.

Stops
-----

An abort of a ring or a bus error stops a job. The control unit raises the
job's bit of ``ctrl_dma_stop`` and stops walking its units, then closes its
operation and write streams with end markers. The DMA issues none of the
job's queued requests and lands its reads as drained. Its operations run
through the lanes as usual, and the DMA drops their output blocks without a
write burst. The job ends once the MAC array reports it done and the DMA
reports its writes done.

SLVERR or DECERR on a data read or write stops the job in the DMA at once.
The DMA holds that stop until ``ctrl_dma_stop`` of the job rises, and
reports the error to the control unit as a data-error event, one job a
cycle. Because the job's writes done waits for that event, the control unit
raises the stop before the job can end, even when the error comes on the
job's last write burst, and the held stop ends with its job.

Reset
-----

Apiary-RNS has one clock and one active-low reset, released through the
engine's reset synchronizer (*Apiary-NTT architecture*, *Reset*). Its last
flop has one copy for each unit: host registers, control unit, DMA, table
store, tile buffer, key FIFO, output buffer and MAC array. Reset pins are
timed as in the engine, in ``make synth-rns`` from the copies and in each
unit's layout from its port.
