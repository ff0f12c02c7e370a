Kaposvar-CHOL architecture
==========================

Kaposvar-CHOL factors INT16 symmetric positive-definite matrices of order 1 to
16 with a left-looking Cholesky algorithm. Up to 16 matrices are in flight, one
in each slot, and their columns are interleaved on one array of eight 16-lane
dot units, so the 16-cycle dependency chain of one column is hidden by the
other slots. The block has one clock and one reset, a 32-bit APB
subordinate for its registers and one 256-bit AXI4 manager for descriptors,
matrices, results and completion records. The slot count is a package
parameter of ``kc_pkg``. The dot-unit count is the ``NumDotUnits`` parameter of
``kc_chol``, 8 in the shipped block and 4, 2 or 1 in the routing
configuration, where each column is issued in several passes.

.. code-block:: text

          APB                                              AXI4 manager
           |                                                 |      ^
   +-------v--------+  descriptors   +-----------------------v------+---+
   |    kc_regs     |<-------------->|             kc_dma             |
   | rings, queues, |                | kc_dma_rd   kc_dma_xfer  kc_dma_wr
   | irq, windows   |                | contexts    landing RAMs  lines, records
   +-------+--------+                +----+-----------+--------^-------+
           | parsed jobs                  |load done  |slot     | writeback
   +-------v--------+  loads, transfers   |           |writes   | beats
   |    kc_sched    |<--------------------+           |         |
   | tags, frames,  |------------------------------+  |         |
   | slots, records |   slot released              |  |         |
   +----------------+<-----------------------+     |  |         |
                                             |     v  v         |
   +----------------+  column issue   +------+---------------+  |
   |  kc_dot_array  |<----------------|       kc_seq         |--+
   | 8 dot units,   |  scale commands | scoreboard, arbiter, |
   | residuals,     |---------------->| pivot compare,       |
   | 16 scale lanes |  pivots         | capture              |
   +--+-------------+                 +---+-------------^----+
      | column writes                     | pivots      | roots
   +--v-----------------------------+  +--v-------------+----+
   |        kc_slot_store           |  |      kc_rsqrt       |
   | 8 row banks, reciprocal store  |  | normalize, seed,    |
   +--------------------------------+  | two Newton steps    |
                                       +---------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``kc_chol``
     - Top level, reset synchronizer and wiring
   * - ``kc_regs``, ``kc_ring``
     - APB register file, one ring engine per client with a 16-entry
       descriptor prefetch queue, window checks, head advance, interrupts,
       enable, halt and drain
   * - ``kc_chol_desc``
     - Descriptor decode of the Cholesky block, shape checks and the A, L
       and B address ranges
   * - ``kc_sched``
     - Deficit round robin dispatch, 48 job tags, landing-frame and slot
       allocation, two-slot guarantee, completion in ring order per client,
       record requests
   * - ``kc_dma_rd``
     - 16 read contexts, descriptor fetches, matrix loads, read data routing by
       ID
   * - ``kc_dma_xfer``
     - Landing buffer of eight 16-beat frames in two single-port RAMs, transfer
       of a frame into a slot through the triangle unpacker, largest-diagonal
       tracking
   * - ``kc_dma_wr``
     - L line, reciprocal, solution and record writes, in-order data response queue, job
       write completion, record acknowledgement
   * - ``kc_slot_store``
     - Eight row banks holding 16 slots of 16 rows of 20-bit elements, one read
       port, transfer and result write ports with element masks, the
       reciprocal store
   * - ``kc_seq``
     - Per-slot column scoreboard, weighted issue arbiter, pivot compare, line
       capture and writeback beats, slot release, with the sub-units
       ``kc_seq_pass`` (issue passes of a reduced build), ``kc_seq_scale``
       (pairing of roots with residuals, scale commands) and the checker
       ``kc_seq_check``, which only simulation builds
   * - ``kc_dot_array``
     - Eight 16-lane dot units (fewer in a reduced build), residual buffer, 16
       scale lanes, pivot finish
   * - ``kc_rsqrt``
     - Reciprocal square root and square root, one pivot per cycle

Job flow
--------

A client writes descriptors into its ring and advances ``TAIL``. Its ring
engine reads new entries into the prefetch queue. Each fetched entry is decoded
once by ``kc_chol_desc``, which flags a bad descriptor and lists the address
ranges that the job touches. The ring engine checks those ranges against the
client's window and queues the job fields unchanged. The decoder is specific to
this block, while ``kc_regs`` and ``kc_ring`` are shared with other blocks. The
scheduler dispatches the head of a queue, gives the job a tag and a landing
frame, and asks the DMA to read the packed triangle into the frame. A
descriptor that failed its checks takes a tag but no frame and completes at
once.

When the frame is full and a slot is free, the scheduler binds them. The
transfer engine reads the frame one beat per cycle and writes each beat into
the slot through fixed wiring, because element (i, k) of the packed triangle
always sits in lane ``t mod 16`` of beat ``t / 16`` with ``t = i(i+1)/2 + k``.
It tracks the largest diagonal element on the way and, after the last beat,
starts the slot in the sequencer with the shift s and the raw ``a_00``. The
frame is free as soon as it has been read, so the memory latency of the next
matrix overlaps the computation of this one.

The sequencer forms ``d_0`` and compares every pivot with the client's
threshold. A passing pivot goes to the square-root unit. Column j of a slot is
issued once column j-1 is written and ``d_j`` has passed. The issue reads the
whole slot in one cycle. The dot array computes every residual of the column
and the partial pivot of the next row, and the residuals wait in the residual
buffer. When the reciprocal of ``d_j`` has returned as well, the sequencer
sends a scale command. The scale lanes produce the whole column in one cycle
and write it back to the slot. The next pivot ``d_(j+1)`` is finished from the
lane of row j+1 while the column is written, and it returns to the sequencer
for its compare. The chain from one reciprocal to the next is 16 cycles, and up
to 16 slots fill it.

Packed L leaves the block in 32-byte lines, and every line is written once.
Line b holds bytes 32b to 32b+31 of packed L, and lane e of the line is element
(i, k) with ``i(i+1)/2 + k = 16b + e``. When column j-1 has been written, rows
0 to j-1 are final and so are bytes 0 to ``j(j+1) - 1``. Each issue read
therefore also captures the next line if it has become whole. A row adds at
most 32 bytes, so one issue finds at most one new line. The line is taken from
the rows of the read by fixed wiring and a multiplexer over b, and it is
registered before the INT16 rounding. The sequencer keeps a count of the lines
written for each slot, and the count is the index of the next line.

After the last column a final capture read takes every line not yet written,
up to three, of which the last can be partial. The reciprocal store is read
next, and the sequencer queues the lines, the reciprocal words and an end
marker to the write side before it releases the slot. A job that fails its
pivot at column j makes the same final read over rows 0 to j-1, and its last
line stops at byte ``j(j+1)``. It writes no reciprocals. The slot can be bound
again in the next cycle, because nothing of the old job remains inside the
compute pipeline.

The writeback queue accepts two beats per cycle. A read that yields three
lines pushes the third one in the following cycle, so the sequencer leaves
only one push lane to the grant after such a read. Room in the queue is
reserved when a read or a tail beat is granted.

Every beat other than the end marker becomes one single-beat write on
``AWID`` 0. Its strobes cover bytes 0 to c-1 of the beat, where c is the byte
count carried in the beat.

.. list-table::
   :header-rows: 1

   * - Beat
     - Address
     - Byte count
   * - Line b of L
     - ``L_ADDR + 32b``
     - 32, or the bytes of L left in a last partial line
   * - Reciprocals 0 to 7, and 8 to 15
     - ``L_ADDR + R``, and ``L_ADDR + R + 32``
     - 4 per diagonal element in the beat
   * - Solution k
     - ``B_ADDR + 32k``
     - 2n for order n

Data write responses are matched to jobs through an in-order queue in which
the end marker of a job follows its last write, so a job's writes are
complete when its marker reaches the head. The scheduler then requests the
record. Records of a client leave in ring order on the client's own AXI ID,
and the ring engine advances ``HEAD`` for each record response.

Descriptor fetch
----------------

A ring engine has one descriptor read at a time. It prepares the read when at
least eight places of its queue are free and offers it until the register file
takes it. The register file takes one request at a time from the four rings
in round robin into its request stage, which drives ``desc_rd_req``. The DMA
takes the request into its descriptor stage, where it waits for a read ID
(context 0, or a free data context while 0 is busy) and for the AR
register. The ring counts the read as in flight from the take until its last
beat has been checked. Every beat passes the DMA's R register, the register
file's beat register and the ring's parse register, so the ring checks it in
the cycle that ends on the third edge after its R handshake.

A stop, which is a disable or a halt, withdraws the client's read at every
stage before AR. On the edge of the stop the ring drops a request that the
register file has not taken. The request stage and the descriptor stage each
drop a request whose client's registered ``ENABLE`` is 0, in the cycle after
the edge of the stop, and report the drop to the ring (the request stage
directly, the DMA on ``desc_rd_drop``), which clears its in-flight state. The
client can therefore be drained one edge after the stop. A request granted
to AR in the cycle that ends on the edge of the stop is already in the AR
register and goes out. Its beats reach the ring after the stop and are
dropped there, and the last of them clears the in-flight state.

Unit interfaces
---------------

Units exchange packed structs from ``kc_pkg``. A valid/ready interface holds
its payload stable until it is accepted. An event is a one-cycle pulse that
the receiver always accepts.

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Kind
     - Contract
   * - ``desc_rd_req``, ``desc_rd_beat``
     - regs, DMA
     - valid/ready, event
     - One burst of up to eight ring entries, one beat per entry. A request
       of a stopped client is withdrawn before it is accepted.
   * - ``desc_rd_drop``
     - DMA, regs
     - event
     - A request of a stopped client dropped in the DMA, one bit per client
   * - ``desc``
     - regs, scheduler
     - level and pop
     - Parsed head of each client's prefetch queue
   * - ``load_req``, ``load_done``
     - scheduler, DMA
     - valid/ready, event
     - Fill a landing frame, report it full or failed
   * - ``xfer_req``, ``xfer_done``
     - scheduler, DMA
     - valid/ready, event
     - Copy a frame into a slot, report the frame free
   * - ``slot_start``
     - DMA, sequencer
     - valid/ready
     - Raised the cycle after the last transfer write at the earliest
   * - slot read
     - sequencer, slot store
     - event
     - Rows are valid in the next cycle and see every write of earlier cycles
   * - ``issue``
     - sequencer, dot array
     - event
     - Aligned with the read data
   * - ``res_ready``, ``scale``
     - dot array, sequencer
     - event
     - A scale command follows the residuals of its column
   * - ``res_wr``, ``col_done``
     - dot array, slot store and sequencer
     - event
     - A column is written and reported in the same cycle
   * - ``pivot``, ``root_req``, ``root``
     - dot array, sequencer, square root
     - event
     - ``d_(j+1)``, passing pivots in the cycle of their compare, results at
       a fixed latency
   * - ``wb``
     - sequencer, DMA
     - valid/ready
     - Lines of L, reciprocal words, solutions and one end marker per job
   * - ``slot_done``, ``wr_done``
     - sequencer, DMA, scheduler
     - event
     - Slot released, data writes of a job acknowledged
   * - ``rec_req``, ``rec_ack``
     - scheduler, DMA, regs
     - valid/ready, event
     - Record write and its response

Slot store
----------

Row r of a slot lives in bank ``r mod 8``, so a bank holds rows b and b+8 of
every slot. Each row is 16 elements of 20 bits, kept as a 256-bit array of
the upper 16 bits and a 64-bit guard array of the lower four, so no array
exceeds 4,096 bits. One read returns all 16 rows of a slot. The transfer port
and the result port write with element masks and never address the same slot
in one cycle, because a slot is either loading or computing. Until column k
is written, element (i, k) holds the raw element of A. The reciprocal store
holds 16 entries of 24 bits per slot in two arrays.

Compute pipeline
----------------

For columns below 8 the dot unit of bank b works as two 8-lane halves on
rows b and b+8. From column 8 on, it computes one 16-lane dot for row b+8.
The unit whose bank holds the pivot row computes the next row's partial pivot
instead, from a second broadcast bus. Products are 20x20 bits, sums are
exact, and the aligned element of A is subtracted in a saturating 48-bit
step.

The number of dot units D is the top-level parameter ``NumDotUnits``, which
can be 8, 4, 2 or 1. Every other resource and every number format is the
same in all builds. With D units the eight banks are served in passes, and
pass g connects unit k to bank ``gD + k``. Column j needs the banks of rows j
to n-1, where bank ``j mod 8`` carries the partial pivot of row j+1. The
sequencer issues one pass for each group of D banks that holds a needed row,
in ascending group order, and skips the other groups. Every pass is one grant
of the issue arbiter and one read of the slot, and passes of different slots
can be interleaved. A pass writes only the residual rows of its own banks
into the residual buffer. ``res_ready`` is sent with the last pass of the
column alone, so the column is scaled once, after all of its passes, and the
scoreboard counts it as written only after that scale. The writeback line
that an issue captures is taken by the first pass. The results are the same
for every D, and only the timing changes. The last column of a matrix is
never issued in any build, because it is scaled from its root alone. A column
whose passes take longer than its root can lengthen the column chain, so the
16-cycle chain holds for eight units, and a one-unit build stretches it to
about 19 cycles in columns with six or more passes.

The single read port bounds the rate of a batch. An order-16 factor needs
the issue passes below and one final capture read, and these take one
read-port cycle each.

.. list-table::
   :header-rows: 1

   * - Dot units
     - Issue passes, order 16
     - Read-port cycles per matrix
     - Read-port cycles, 64 matrices
   * - 8
     - 15
     - 16
     - 1,024
   * - 4
     - 27
     - 28
     - 1,792
   * - 2
     - 51
     - 52
     - 3,328
   * - 1
     - 99
     - 100
     - 6,400

The 16 scale lanes take a 24-bit window of each residual, chosen from the
pivot's exponent, multiply it by the 18-bit reciprocal, round to nearest and
saturate to 20 bits. The square-root unit normalizes its input by an even
shift to a 16-bit mantissa, reads a seed from a 96-entry table and runs two
Newton steps. The arithmetic of every step is fixed in the interface
specification, section "Numerics".

The pivot of row j+1 does not wait for the column write. Its lane value is
squared as two half products in the cycle the column is assembled, and the
halves are subtracted from the partial pivot in the next cycle. The sequencer
compares a pivot in the cycle it arrives and sends a passing one to the
square-root unit in the same cycle. The square-root unit registers the pivot
before any arithmetic. A scale command bypasses the sequencer's queue when the
queue is empty, and otherwise leaves one per cycle in queue order.

The latencies below are fixed, apart from the wait in the scale queue. The
chain of one column is the sum of the last five rows, and the issue is its
last pass.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``issue``
     - ``res_ready``
     - 4
   * - Later of ``res_ready`` and ``root``, queue empty
     - ``scale``
     - 1
   * - ``scale``
     - ``res_wr`` and ``col_done``
     - 4
   * - ``col_done``
     - ``pivot`` of the next column
     - 1
   * - ``pivot``
     - ``root_req``
     - 0
   * - ``root_req``
     - ``root``
     - 10

Solve
-----

A solve job keeps its right-hand sides in the slot next to L. Rows 0 to 7
use only their low eight elements for L, so their high halves hold the four
vectors: element i of right-hand side k is stored in row ``2k + i / 8`` at
element ``8 + i mod 8``. The transfer writes b there from frame beats 9 to 12,
and every step overwrites an element of b with its y' and then its x', so the
solution leaves the slot in place of b.

After the last column of L, the sequencer runs n forward steps and then n
back steps. The unit that serves bank k takes right-hand side k as its
broadcast operand, gathered from the high halves of rows 0 to 7, and row i
of L as its row operand for a forward step. For a back step it takes element
i of every row instead, which is column i of L, because the issue read
returns all 16 rows in one cycle. The unit's sum leaves the adder tree on
residual row ``8 + k``, and the scale command scales it with the reciprocal
of row i, read from a one-entry port of the reciprocal store. A step with
``NRHS`` right-hand sides uses banks 0 to ``NRHS - 1`` and takes
``ceil(NRHS / D)`` passes, so it is one issue with eight or four units. An
order-16 solve with four right-hand sides takes 32 step passes with eight or
four units, 64 with two and 128 with one. The result is
written back as one masked element per right-hand side. After the back steps
one capture read per right-hand side produces its solution beat.

Issue arbiter
-------------

``kc_seq_arb`` grants the read port to one requesting slot in the cycle of the
request, and its grant is valid whenever any slot requests. Every client holds
a credit count, which is 0 after reset, and the clients with a requesting slot
and credit left form the pool. When no requesting client has credit left, a new
round starts in which the pool holds every requesting client and the credit of
every client is reloaded with its weight, where a weight of 0 counts as 1. The
client is picked round robin from the pool as the first pool client in
ascending order after the client of the last weighted grant, and the slot is
picked among that client's requesting slots as the first one after its last
weighted slot, with both pointers at 0 after reset. A weighted grant costs its
client one credit and moves both pointers to the grant. A requesting slot that
is not granted counts its consecutive waiting cycles up to 16, and the count is
cleared when the slot stops requesting or is granted. When the slot that
started waiting first (the lower slot number among slots that started in the
same cycle) has waited 16 cycles, it is granted ahead of the weights without a
charge and without moving a pointer. No slot therefore waits more than 16
cycles plus one cycle for each slot that started waiting before it.

Reset
-----

``rst_ni`` is synchronized by ``kc_rst_sync``, which asserts asynchronously
and releases on the second clock edge. Every unit resets from its output.
Every valid and ready output of the ports and ``pready_o`` come from flops
that reset to 0, so no port accepts a transfer while the logic behind it is in
reset.
