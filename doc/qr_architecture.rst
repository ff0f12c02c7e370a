Kaposvar-CHOL QR engine architecture
====================================

The QR engine, ``kc_qr``, reduces each least-squares problem ``[A | b]`` to
its triangular factor by Givens rotations applied row by row. Up to 16
problems are in flight, one in each slot, and every slot keeps four row
contexts, so 64 independent rotation chains share one generator and one
rotation array that accept one operation per cycle. The block has one clock,
one reset, a 32-bit APB subordinate and one 256-bit AXI4 manager, and it
shares its register file, client rings, square-root unit, issue arbiter,
RAM wrappers, FIFOs and reset synchronizer with ``kc_chol``. Everything that
is seen at the ports is given in the Kaposvar-CHOL QR engine interface
specification.

.. code-block:: text

          APB                                          AXI4 manager
           |                                             |      ^
   +-------v--------+  descriptors   +-------------------v------+---+
   |    kc_regs     |<-------------->|           kc_qr_dma          |
   | kc_ring x 4    |                | read contexts, scan, landing |
   +--+-------------+                | RAM, beat buffer, records    |
      | kc_qr_desc                   +--+------+------+------^------+
   +--v-------------+   bind            |scan  |landed|land  |beats
   |  kc_qr_sched   |---------------+---v------v--+   |data  |
   | DRR, tags,     |<--------------|  kc_qr_seq  |   |      |
   | kept slots,    |  job end      | contexts,   |   |      |
   | records        |               | scoreboard, |   |      |
   +----------------+               | phases      |   |      |
                                    +------+------+   |      |
                                           | issue    |      |
          +----------------+---------------+--------+ |      |
          |                |               |        | |      |
   +------v------+  +------v-------+  +----v------+ | |      |
   | kc_qr_gen   |->| kc_qr_rot    |<-| kc_qr_    | | |      |
   | d, kc_rsqrt,|  | contexts, 9  |->| rstore    | | |      |
   | newton, c s |  | lanes, format|  | R RAM     | | |      |
   +-------------+  +------+-------+  +----+------+ | |      |
                           |               |        v |      |
                           |          +----v--------+-+      |
                           +--------->| kc_qr_back  |--------+
                                      +-------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Registers and client queues
     - ``kc_regs``, ``kc_ring`` (shared), ``kc_qr_desc``
     - APB registers, four rings with prefetch, head advance, interrupts, ID;
       ``kc_qr_desc`` decodes the QR descriptor for the shared rings
   * - Job scheduler
     - ``kc_qr_sched``
     - DRR by weight over the 16 slots charged with the issue cycles
       received, slot shares, two-slot guarantee, two kept slots, 64 job
       tags, ring-order records
   * - DMA
     - ``kc_qr_dma``
     - read contexts, descriptor fetch, scan and column squares, landing
       buffer, row streaming, R, x and record writes
   * - Sequencer
     - ``kc_qr_seq``
     - four row contexts per slot in age order, R-row busy and empty flags,
       zero skip, phases of a problem, issue arbitration through
       ``kc_seq_arb``, the shared issue pipe ``kc_qr_pipe``
   * - Rotation generator
     - ``kc_qr_gen``
     - ``d = p^2 + q^2``, ``kc_rsqrt`` (shared, unchanged), one Newton step on
       d, c and s
   * - Rotation array
     - ``kc_qr_rot``
     - context rows, nine rotation lanes, loads and moves, residual terms,
       formatting of R beats
   * - R store
     - ``kc_qr_rstore``
     - R and z of 16 problems in a 1R1W RAM behind ``kc_ram_1r1w``, diagonal
       copies, row maxima, residual sums, reciprocals, output exponents
   * - Back substitution
     - ``kc_qr_back``
     - x of 16 problems, the back-substitution dot product, formatting of the
       x beat

Units talk through valid signals with packed-struct payloads from
``kc_qr_pkg``. Inside the compute pipeline nothing stalls: every unit acts
on an issued operation a fixed number of cycles after its issue, so the
sequencer's scoreboard alone decides what may issue. The issued operation
travels in one shared pipe (``kc_qr_pipe``, inside the sequencer) of
``QrPipeDepth`` stages, stage k holding the valid bit and the issue of the
operation issued k cycles ago. Only the valid bits are reset, and every unit
decodes the stages it acts on from this pipe.

Job flow
--------

The rings fetch and check descriptors as in ``kc_chol``, with
``kc_qr_desc`` supplying the check ranges and the payload. The scheduler
binds a job to a free slot and a job tag, and sends the bind to the DMA, the
sequencer, the R store and the back-substitution unit, which clear the
slot's state.

The DMA then scans the problem. It reads every row of ``[A | b]`` once in
bursts of up to eight beats, sums the exact squares of each of the n + 1
columns in per-slot accumulators and writes rows 0 to 15 into the slot's 16
landing entries (entry ``i mod 16`` for row i). When the last scan beat has
returned it reports the shift. Rows 16 onward are streamed while the slot
rotates: row i is read again into entry ``i mod 16`` once row i - 16 has been
moved out, and a burst is requested when its entries are free. Each row
written into the landing buffer is reported to the sequencer with a flag per
element of A that is not zero (elements n to 7 count as zero).

The sequencer moves landed rows in row order into the slot's four contexts
and rotates them into R. After the last row it checks rank, requests the
reciprocals and the residual root, chooses the output exponents, runs back
substitution for ``OPCODE`` 1 and issues the writeback reads of R and x.
When the last beat has left the pipeline and the DMA has ended every read of
the job, the sequencer reports the end of the job and the slot is free for
the next bind in the next cycle. The scheduler writes the record when the
job's data writes have all had their responses, in ring order per client.

Scheduling
----------

The scheduler dispatches by deficit round robin over the four clients, with
a quantum of 128 issues per unit of weight, and a client pays for the issue
cycles its jobs receive. The sequencer counts the issue cycles of each
client and hands the four counts to the scheduler with every job end, each
count covering the cycles after the previous job end. The scheduler
subtracts them from the deficits in the next cycle. A descriptor refused
before dispatch takes no slot and is charged one issue when it is popped.
The counts arrive only with job ends, but a slot is freed only by a job end,
so the deficits are current whenever a job can be bound. Between two job
ends every slot runs at most one job of at most ``(m + 3)(n + 1)`` issues,
which bounds a count to 16 x 603 and sets its width to 14 bits.

A client is in credit while its deficit is above zero, and it is ready when
it has a job at the head of its queue that the tag and slot rules allow.
Ready clients are served in this order, in round robin within a group:

#. clients that hold fewer than two slots (the two-slot guarantee)
#. clients in credit that hold no more slots than their share
#. the other clients in credit

The share of client c is ``16 w_c / W``, where W sums the weights of the
clients that have work or hold slots, and the test ``s_c W <= 16 w_c`` needs
no divide. A client that holds two slots or more above its share is not
ready while another client is. Both tests are registered, so they use the
counts of the cycle before and keep the multiplies off the dispatch path. When a client is ready but none is in
credit, every client with work or slots receives one quantum, up to two
quanta, and a client with neither gives up its credit but keeps its debt.

Every saturating client offers well above its share of the issue cycles
from the slots it holds, so the issue arbiter decides the shares, and a
cycle that one client cannot use goes to the others. A charge at dispatch
would balance the work handed out rather than the cycles received, and a
client whose slots issue slowly would run out of credit and lose slots.
Charged as it is served, a client that lags keeps its credit and takes the
next free slots. The share order keeps the slots close to the weights, so the
deficits only correct the remainder, and the limit of two slots above the
share bounds the overshoot before the counts of new jobs come back. A client
whose queue is empty while it still holds slots, which happens when its
ring waits on the record of an older job, keeps its credit and its quanta
because its slots still take issue cycles. The two-quanta cap bounds the
cycles such a client can make up. A client out of credit still receives
the cycles of the slots it holds, so its deficit can fall below zero, down
to a floor of two of the largest quanta plus 16 jobs of 603 issues.

Tags and records
~~~~~~~~~~~~~~~~

A job takes one of 64 tags at dispatch, and one client holds at most 48. The
tag rule of ``kc_chol`` keeps two tags for every client that holds fewer
than two. Records are written in ring order, so a finished job keeps its tag
until the records ahead of it have been taken. A 64 x 8 job at the head of a
weight-4 client's ring takes about 4,000 cycles even at a slot's full rate,
while the client's other slots finish about 17 jobs of 16 x 4 behind it, and
with 24 tags per client the client stopped dispatching for want of a tag.
48 tags per client leave room for that case, and the share tests count the
cycles in which a client has a waiting job and no free tag.

The scheduler frees a tag in the cycle the DMA takes the job's record.
Open records, from that cycle to their write responses, are limited to 32
per client, a limit of its own that does not follow the tag count. The
scheduler offers the DMA a record only for a client below its limit, so a
client whose write responses are held keeps only its own records back.

Issued operations
-----------------

The sequencer issues at most one operation per cycle. Cycle I is the cycle
in which ``issue_valid`` is high, and every other unit acts at a fixed
offset from I. A value written in cycle W is seen by an operation issued in
any cycle after W.

.. list-table::
   :header-rows: 1

   * - Operation
     - Issued when
     - Effect
   * - ``QrMove``
     - the slot's shift is known, the next landed row has A elements that are
       not all zero and a context is free
     - landing read at I+20, context written at I+22 with ``a << sh``,
       elements n to 7 zeroed
   * - ``QrZeroRow``
     - the slot's shift is known and the next landed row has A elements that
       are all zero
     - landing read at I+20, ``(b << sh)^2`` added to the residual sum at I+23
   * - ``QrLoad``
     - a context's next nonzero element is j and R row j is empty
     - R row j written at I+22 with the context negated when ``v_j < 0``, the
       context is consumed
   * - ``QrRotate``
     - a context's next nonzero element is j and R row j is loaded
     - operands at I+1, c and s at I+19, R row read at I+18, R row and
       context written at I+22, ``v_8^2`` added at I+23 when the new A
       elements are all zero
   * - ``QrRecip``
     - full rank and ``OPCODE`` 1, once per row
     - ``(y, h)`` of ``R_jj^2`` at I+19, stored by the R store
   * - ``QrRoot``
     - after rotation, once
     - ``RN`` of the residual sum at I+19, stored by the R store
   * - ``QrExp``
     - after the reciprocals and the root are written
     - output shift, ``FX`` and the returned residual at I+22
   * - ``QrBack``
     - ``OPCODE`` 1, full rank, after the exponent result, i = n-1 down to 0,
       each after the last
     - R row read at I+18, ``X_i`` written at I+30
   * - ``QrWbRow``
     - after the exponent result, once per row, with a write credit
     - R row read at I+18, formatted beat to the DMA at I+21, a zero beat
       when the issue carries the row's empty flag
   * - ``QrWbX``
     - after the last ``QrBack``, with a write credit
     - formatted x beat to the DMA at I+21, with the output shift qx that
       ``kc_qr_back`` keeps from the largest ``|X_i|`` written

An operation's writes finish at I+23, so the sequencer counts the slot's
operation complete from cycle I+24 (``QrDoneAt``), and a back-substitution
step from I+31. The exponent result (output shift q, ``FX`` and the
returned residual) reaches the sequencer at I+22 of ``QrExp``, and the
writeback reads and back substitution wait for it. A landing entry is free
from I+21 of the ``QrMove`` or ``QrZeroRow`` that reads it, and a context
is free once the sequencer has seen the write-back of its last operation,
because a new row's move writes the context only at its own I+22.

The record fields and the issue counts of the four clients travel with the
job end from the sequencer to the scheduler. The sequencer collects ``SAT``
per slot from the write-backs, the exponent result, the back-substitution
steps and the formatted beats, and forms ``R_EXP = q - sh`` and
``X_EXP = qx - FX``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - I
     - issue register; R store reads the diagonal copy and residual sum, the
       rotation array reads context element j
   * - I+1 to I+2
     - generator: squares and ``d = p^2 + q^2``
   * - I+3 to I+12
     - ``kc_rsqrt`` on ``d >> k``
   * - I+13 to I+16
     - Newton step on d to 32 bits
   * - I+17 to I+18
     - c and s; R store reads R row j
   * - I+19 to I+21
     - lane products, sums, rounding and saturation
   * - I+22
     - R row, context and diagonal copy written
   * - I+23
     - residual term added

A context may issue its next step in the cycle after its write-back at
I+22 is seen by the sequencer, so the chain from issue to the next issue of
the same context is 24 cycles against the budget of 28.

The issued operation travels down one issue pipe of 30 stages, stage k
holding the operation issued k cycles earlier, and every unit takes its
fields from the stage of its own offset. The units share this pipe instead
of keeping a copy each.

Scoreboard
----------

Each slot has four row contexts, kept in age order, and the oldest holds the
earliest row still being rotated. Every context has the index of its next
nonzero element and an in-flight bit, and every R row has a busy bit and an
empty flag. A context may issue step j when its own previous operation has
been written back, R row j is not busy, and every older context has passed
step j (issued it, skipped it, finished or been consumed). The busy bit is
set at issue and cleared when the sequencer sees the write at I+22, and the
empty flag is set at bind and cleared when the load issues.

Rows can finish out of order, because a load consumes its row at once while
an older row is still rotating, so the contexts keep an age order among
themselves instead of fixed positions. A finished context leaves the order,
and a landed row moved into any free context joins it as the youngest.
Inside the slot the oldest ready context goes first, then the younger ones in
age order, then a move, then the operations of the end of the problem.

R row j takes one rotation per chain, and a row holds its context for
n + 1 chains (the move and n steps), so a slot rotates at most min(4, n)
steps per chain, and a problem of n unknowns needs n contexts to keep R row
0 busy. Four contexts let every saturating client offer well above its
share for n of 3 or more, so the issue arbiter decides the shares rather
than the number of slots each client holds. Problems with n of 1 or 2 gain
little from the extra contexts.

Issue arbitration
-----------------

The issue arbiter ``kc_seq_arb`` picks one slot per cycle among the slots
with an operation ready. Its QR rules sit behind parameters that ``kc_chol``
leaves at their defaults, so ``kc_chol`` keeps its round robin within a
client and its results. The first rule that applies decides:

#. the age rule of ``kc_chol``, a slot that has waited 64 cycles
   (``QrIssueAgeLimit``, 16 in ``kc_chol``), the oldest first
#. a lone slot, whose client holds no other slot, several in turn
#. the weighted pick over the clients, and within the chosen client the slot
   whose job is earliest in the client's ring order

Jobs of a client bind in ring order, so the earliest job is the one bound
first, and it goes first because its record holds back every later record of
the client. Without the lone rule a
lone 32 x 8 job of the weight-1 client at 8:4:2:1 would get one cycle in 15,
about 4,305 cycles for its 287 issues, against about 2,350 cycles on an idle
engine. The rule gives a client at most one slot's rate, about one sixth of the
issue cycles, and never applies to a saturating client, which holds two
slots or more.

Every grant is charged to the credit of its client, whichever rule made it.
A charge that finds no credit left is kept as debt, up to 127 units per
client. When a new round starts, each client is reloaded to its weight less
its debt, and debt beyond the weight is carried into the next round. The new
round is opened by a client that still has credit after the reload, when
there is one. Otherwise the client after the last weighted grant would take a
grant on debt in every round and never pay it back. Over a long window every
client with work is served in proportion to its weight, as long as its own
aged and lone grants stay below its share. Debt reaches its limit only when
they do not, and the excess is then dropped.

With all 16 slots ready in every cycle, the slots of a client other than its
earliest one are served by age alone. At an age limit of 16 these aged
grants, one per slot whatever the weight, decided a large part of the
shares, which is why the QR engine waits 64 cycles and charges them.

A ready slot is served within 79 cycles of the first cycle it is ready,
because it reaches the age limit after 64 cycles and only the slots that
started waiting before it, 15 at most, are served ahead of it from then on.
A cycle that no slot of a client can use goes to the other clients and is
not given back in a later round. The scheduler makes up for it, because the
client keeps the credit for that cycle and takes more slots.

Drain and weight changes
------------------------

The drain bound of the specification is derived from the largest job, a
64 x 8 problem with ``OPCODE`` 1, which issues at most ``(m + 3)(n + 1) =
603`` operations. A slot with an operation ready reaches the age limit of 64
cycles and then waits at most for the 15 slots that reached it earlier, so it
has an operation ready in at most 80 cycles per issue, or 48,240 cycles for
the job. Neither the lone-slot rule nor the weights can hold an aged slot
back, because the age rule comes first. In every other cycle that is not
memory time, an operation of the job is in flight on one dependency chain,
and the longest chain of the job is 3,761 cycles. In it each step waits 24
cycles for the previous step of its row and for the same step of the row
ahead, a move waits for the write-back of the row four places older, and
the end of the problem adds the root, the exponents, eight
back-substitution steps of 31 cycles and the writeback. Zero elements only
remove operations. The sum, 52,001 cycles, is stated as 57,344 cycles per
job. Waits for a read ID or a write credit that other clients' requests hold
depend on the memory alone and are not counted by the specification. A
writeback operation that waits for a write credit drops out of the age
order and enters it again when the credit returns, so those waits are not
bounded by the age rule.

After a ``WEIGHT`` write, every job bound before it leaves its slot within
the drain bound plus its own memory time, and the jobs bound later follow
the new shares. With the 100-cycle memory of the measurement, a 64 x 8 job
makes at most 16 read bursts (nine for the scan and seven for the rows read
again) and nine data writes, each outstanding for at most 228 cycles (the
latency and the beats of the 16 read IDs on one channel), which is 5,700
cycles. One arbiter round (at most 60 weighted grants) and one scheduler
round (128 issues per unit of weight, at most 7,680 issue cycles) then bring
the credits and deficits to the new weights. A debt of 127 grants is paid
only at reloads, one weight a round, while the client's two aged slots can
add up to two grants every 65 cycles. With the sum of the weights at most 16
times the smallest, the lightest client's share is at least 1/16 of the
cycles and its debt falls by at least 1/16 - 2/65 of a grant a cycle, so it
is paid within 4,006 cycles. The total, 74,790 cycles, is stated as a
settling time of 76,000 cycles. With a larger spread of weights the aged
grants of the lightest client's two slots can pass its share, its debt then
stays at 127, and neither the settling time nor the share holds.

DMA and AXI
-----------

Reads use 16 contexts, each one burst of at most eight beats with ARID equal
to the context number, and context 15 is kept for descriptor fetches. A
descriptor request waits in the DMA's descriptor stage for context 15 and the
AR register, and a stop withdraws it there and in the register file's request
stage as in ``kc_chol`` (Kaposvar-CHOL architecture, section "Descriptor
fetch"). Descriptor beats go from the R channel to the register file without
a register, so the ring checks a beat in the cycle that ends on the second
edge after its R handshake, one edge earlier than in ``kc_chol``.

The landing buffer is one 256 x 256 single-port RAM behind ``kc_ram_sp``, 16
entries per slot. A move's read at I+20 is reserved when the move issues
and has the port. A read-data beat that meets a reserved read goes into a
one-entry skid buffer, and ``rready`` is low while the skid is full, so four
moves in consecutive cycles against a streaming burst lose no beat and no
move reads late. A row counts as landed, and can be moved, only once its
beat is in the RAM. A row burst is requested only for free entries.

Data beats arrive at I+21 in an eight-entry buffer whose free places are
handed to the sequencer as write credits. Each beat is written as a
single-beat burst on ID 0, and its response is matched to the job through
an in-order queue. A job's data writes are finished when the response of
its last beat has returned. Records are written on ID 1 + c as in
``kc_chol``. The DMA counts each client's open records from the cycle it
takes them to their responses and reports which clients are at the limit of
32. The scheduler picks a record only for a client below it, because it frees
a job's tag as soon as the record is taken and the subordinate may hold the
responses for any time. Records of the other clients keep being written.

The DMA issues every request as it comes and does not check it against the
window. The ring range is checked when the client is enabled, and the
ranges of a job when its descriptor is parsed, so a job that would leave its
window is never bound. The window and the ring can be written only while the
client is drained, which excludes any fetch, job or record of the client in
the DMA. The argument and the assertions that keep it checked are given in
the QR engine test plan, section "Window of every request".

An SLVERR or DECERR on a row read ends only that job. The DMA reports it to
the sequencer at once, requests no further burst for the job, drops its
remaining beats and reports the end of its reads when every burst of the
job has returned. The sequencer issues nothing more for the slot, waits for
its operations in flight and ends the job without writes.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Kind
   * - R store, 16 slots x 8 rows x 9 x 28 bits
     - 32,256 bits
     - 1R1W RAM, four fakeregfile_128x64 under ``KC_RAM_MACROS``
   * - Landing buffer, 16 slots x 16 rows x 256 bits
     - 65,536 bits
     - single-port RAM, one fakeram7_256x256 under ``KC_RAM_MACROS``
   * - Context rows, 16 slots x 4 x 9 x 28 bits
     - 16,128 bits
     - flops, one array of 64 x 28 bits (1,792 bits) per rotation lane
   * - Diagonal copies, row maxima, reciprocals, residual sums, x, column
       sums of the scan (16 slots x 9 x 37 bits)
     - under 4,096 bits each array, x and the column sums split by column
     - flops

The element width is 28 bits and c and s carry 22 fraction bits, because a
NumPy model of the plan's 24-bit elements and 20-bit c and s missed the
2 LSB accuracy target on about 3% of problems with condition number up to
1,000, while 28 and 24 bits missed none of 1,500.

Targets
-------

The targets of the QR engine are those of its plan, measured at the top
level with the 100-cycle memory. None is set from a result.

.. list-table::
   :header-rows: 1

   * - Figure
     - Workload and measurement points
     - Target
   * - Batch
     - 64 problems of 32 rows and 8 unknowns, ``OPCODE`` 1, one client
       submitting and all four enabled, no random backpressure, from the
       doorbell to the last record write
     - 24,000 cycles
   * - Idle-client latency
     - one 32 x 8 problem from an idle client while three clients saturate,
       at several injection phases, the worst reported, at equal weights and
       at 8:4:2:1 with the idle client at weight 1
     - 1.5 times its idle-engine latency
   * - Issue share
     - four saturating clients weighted 4:2:1:1, mixed sizes, 20,000 cycles
     - within 5% of the weights
   * - Issue share at other weights
     - the same at 1:1:1:1 and at 8:4:2:1
     - within 5% of the weights
   * - Drain
     - a disabled client's jobs while the other clients saturate
     - the specification's bound per job
   * - R and z accuracy
     - at least 1,000 random problems with condition number up to 1,000,
       input scales from full range to single digits, against float64 QR
       with a positive diagonal
     - every element within 2 LSB for at least 99% of problems
   * - Residual norm
     - the same problems, with b scaled like A (its largest element that of
       A), against float64
     - within 2 LSB
