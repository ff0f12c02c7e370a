Kaposvar-CHOL QR engine interface specification
===============================================

The QR engine, ``kc_qr``, solves batches of small linear least-squares
problems, minimizing ``||A x - b||`` for an INT16 matrix A of m rows (1 to 64)
and n unknowns (1 to 8) with one right-hand side b, by Givens rotations. For
every problem it returns the upper triangular factor R with ``z = Q^T b`` and
the residual norm, and on request the solution x. Four clients share one copy
of the block through their own descriptor rings in system memory.

This document specifies everything that can be seen at the ports of
``kc_qr``. It is the reference from which the transaction-level model and the
tests are written. Where a rule is the same as in ``kc_chol``, this document
says so and names the section of the Kaposvar-CHOL interface specification
that gives it. Those rules hold for ``kc_qr`` word for word, with "matrix"
read as "problem".

Ports
-----

The ports of ``kc_qr`` have the names, widths and meaning of the ports of
``kc_chol`` (Kaposvar-CHOL interface specification, section "Ports"): clock
``clk_i``, active-low asynchronous reset ``rst_ni``, the 8-bit instance
strap ``inst_id_i``, a 32-bit APB4 subordinate, one AXI4 manager with 32-bit
addresses, 256-bit data and 4-bit IDs, and four interrupt lines ``irq_o``.
``kc_qr`` has no parameter.

Clock and reset
---------------

Reset behaves as in ``kc_chol`` (Kaposvar-CHOL interface specification,
section "Clock and reset"). While ``rst_ni`` is low or the reset
synchronizer has not yet released, ``pready_o``, every AXI valid and ready
output and every ``irq_o`` bit are low, and an APB access that starts in the
first cycle after ``rst_ni`` rises succeeds.

Registers
---------

The register map, the access rules, the client registers, the ring protocol,
interrupts, disable, drain and halt are those of ``kc_chol``
(Kaposvar-CHOL interface specification, sections "APB and registers",
"Ring protocol", "Errors" and "Disable and drain"), with the exceptions in
the table below.

.. list-table::
   :header-rows: 1

   * - Register
     - Value or meaning in ``kc_qr``
   * - ``ID`` (0x000)
     - 0x4B510100: [31:16] block identifier 0x4B51, [15:8] major version 1,
       [7:0] minor version 0
   * - ``CONFIG`` (0x008)
     - 0x04400910: [7:0] slots (16), [15:8] rotation lanes (9), [23:16] job
       tags (64), [31:24] clients (4)
   * - ``EPSILON`` (client offset 0x24)
     - [15:0] rank threshold, unsigned, in units of one LSB of A
   * - Descriptor read error and the last beat of a descriptor read
       (sections "Client registers" and "Disable and drain")
     - The halt, and ``DRAINED`` after the last beat, come on edge 2 after
       the R handshake of the beat instead of edge 3, and a read error halts
       the client only if ``ENABLE`` is still set after edge 1.
   * - Drain bound (section "Disable and drain")
     - 57,344 cycles per job of the stopped client that holds a slot,
       counted as in ``kc_chol``, with at most 48 dispatched jobs. Cycles in
       which the job waits for a read ID or a place in the write-data buffer
       that other clients' requests hold are not counted either. A job holds
       its slot from before the first read of its rows until before its
       record rises on AW.

Descriptor
----------

A descriptor is one 32-byte ring entry. Words are little endian and word w
lies at byte 4w of the entry.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - ``OPCODE``: 0 factor, 1 factor and solve
   * - 0
     - [14:8]
     - ``ROWS``, m, 1 to 64
   * - 0
     - [19:16]
     - ``COLS``, n, 1 to 8
   * - 1
     - [15:0]
     - ``USER_TAG``, returned in the record
   * - 2
     - [31:0]
     - ``A_ADDR``, address of the rows of ``[A | b]``
   * - 3
     - [31:0]
     - ``R_ADDR``, address of the R output
   * - 4
     - [31:0]
     - ``X_ADDR``, address of the x output, used only with ``OPCODE`` 1

Every other bit of the entry is ignored. A descriptor is bad when
``OPCODE`` is not 0 or 1, m is outside 1 to 64, n is outside 1 to 8,
``A_ADDR`` or ``R_ADDR`` is not a multiple of 32, or ``OPCODE`` is 1 and
``X_ADDR`` is not a multiple of 32. A bad descriptor completes with
``BAD_DESC``. A descriptor that is not bad and one of whose ranges lies
outside the client's window completes with ``WINDOW_ERR``. The ranges are
``[A_ADDR, A_ADDR + 32m)``, ``[R_ADDR, R_ADDR + 32n)`` and, for ``OPCODE``
1, ``[X_ADDR, X_ADDR + 32)``. Neither makes any AXI request for the job.
The problem m < n is legal and always ends ``RANK_DEF``.

Data in memory
--------------

Row i of ``[A | b]``, for i from 0 to m-1, is the 32-byte beat at ``A_ADDR +
32i``. Its INT16 elements are little endian, element e at byte 2e. Elements
0 to n-1 hold a_i0 to a_i(n-1), element 15 holds b_i, and elements n to 14
are ignored.

R is written as n beats, row j at ``R_ADDR + 32j`` with every strobe set.
Element k of row j holds the returned R_jk for k from j to n-1, element 15
holds the returned z_j, and every other element is zero.

For a problem that ends ``DONE`` with ``OPCODE`` 1, x is written as one beat
at ``X_ADDR`` whose strobes cover bytes 0 to 2n-1, so the rest of the beat
is left unchanged. Element i, for i from 0 to n-1, is the returned x_i.

Record
------

When a job is complete, its 32-byte record is written over its own ring
entry with every strobe set. Words 2 to 7 are zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [0]
     - ``PHASE``, as in ``kc_chol``
   * - 0
     - [6:4]
     - ``STATUS``
   * - 0
     - [7]
     - ``SAT``, a value was clipped (section "Saturation")
   * - 0
     - [11:8]
     - ``FAIL_COL``, the first rank-deficient column of a rank-deficient
       problem, also when its status is ``WRITE_ERR``, else 0
   * - 0
     - [23:16]
     - ``R_EXP``, signed exponent of R, z and the residual norm
   * - 0
     - [31:24]
     - ``X_EXP``, signed exponent of x
   * - 1
     - [15:0]
     - ``USER_TAG`` of the descriptor
   * - 1
     - [31:16]
     - ``RESIDUAL``, the returned residual norm

A returned element v of R or z and the residual norm stand for the real
value ``v * 2^R_EXP`` in units of the input elements, and a returned x_i
stands for ``x_i * 2^X_EXP``.

.. list-table::
   :header-rows: 1

   * - ``STATUS``
     - Name
     - Written before the record
     - Fields
   * - 0
     - ``DONE``
     - R, and x for ``OPCODE`` 1
     - all; ``X_EXP`` is 0 for ``OPCODE`` 0
   * - 1
     - ``RANK_DEF``
     - R
     - ``FAIL_COL``, ``SAT``, ``R_EXP``, ``RESIDUAL``; ``X_EXP`` is 0
   * - 2
     - ``READ_ERR``
     - nothing
     - every field but ``PHASE``, ``STATUS`` and ``USER_TAG`` is 0
   * - 3
     - ``WRITE_ERR``
     - every data write is still made
     - as the job would have returned without the error, so ``FAIL_COL``
       does not tell whether x was written, and software must treat every
       output of the job as lost
   * - 4
     - ``WINDOW_ERR``
     - nothing
     - every field but ``PHASE``, ``STATUS`` and ``USER_TAG`` is 0
   * - 5
     - ``BAD_DESC``
     - nothing
     - every field but ``PHASE``, ``STATUS`` and ``USER_TAG`` is 0

Numerics
--------

Notation
~~~~~~~~

All quantities are integers. ``a >> k`` is an arithmetic shift right, which
rounds toward minus infinity, and ``a << k`` is exact. ``sat_w(x)`` clips x
to the signed range ``-2^(w-1)`` to ``2^(w-1) - 1``. ``bitlen(x)`` is the
number of bits of x >= 0, so ``bitlen(0) = 0`` and ``bitlen(1) = 1``.
``rnd_q(x)`` is x when q = 0 and ``(x + 2^(q-1)) >> q`` when q > 0. Sums
and products are exact.

Scale of the problem
~~~~~~~~~~~~~~~~~~~~

For every column k of ``[A | b]``, the n columns of A and b, the block sums
``S_k = sum_i a_ik^2`` exactly over all m rows. With ``S = max_k S_k`` the
shift of the problem is ``sh = min(25, (52 - bitlen(S)) >> 1)``, so the
largest column norm times ``2^sh`` is below ``2^26``. Inside the block row i
is the vector v of nine elements ``v_k = a_ik << sh`` for k < n, ``v_k = 0``
for n <= k < 8, and ``v_8 = b_i << sh``.

Square root and reciprocal
~~~~~~~~~~~~~~~~~~~~~~~~~~

For an integer d >= 1 the block computes ``(y, h, SQ)`` as follows. The
first steps are those of the square-root unit of ``kc_chol``, which takes
values below ``2^47``. A larger d is first shifted right by an even amount
k, the smallest that leaves ``d >> k`` below ``2^47``, and k = 0 otherwise.

* Let ``b = bitlen(d >> k)`` and ``E = b - 16`` when b is even, ``E = b - 15``
  when b is odd. The mantissa m is ``(d >> k) << -E`` when E <= 0 and ``((d >>
  k) + 2^(E-1)) >> E`` when E > 0. When that rounding gives ``m = 2^16``, m
  becomes ``2^14`` and E grows by 2. Then ``h = E / 2 + k / 2``.
* The seed table has entries ``T[i] = floor(2^10 * sqrt(128 / (i + 0.5)) +
  0.5)`` for i from 32 to 127, computed in double precision. With ``y0 = T[m
  >> 9]``: ``t0 = (m * y0 * y0) >> 16``, ``y1 = (y0 * (3 * 2^20 - t0)) >>
  15``, ``t1 = (m * ((y1 * y1) >> 2)) >> 16``, ``y2 = (y1 * (3 * 2^30 - t1))
  >> 19``, ``RCP = min((y2 + 2^10) >> 11, 2^18 - 1)`` and ``SQ = min((m * y2
  + 2^25) >> 26, 2^18 - 1)``.
* One more Newton step uses d to 32 bits: ``D = d << (16 - 2h)`` when 2h <=
  16 and ``D = d >> (2h - 16)`` otherwise, ``t = (D * RCP * RCP) >> 36``, and
  ``y = (RCP * (3 * 2^30 - t)) >> 26``.

Then ``y * 2^(-30 - h)`` approximates ``1 / sqrt(d)`` and ``SQ * 2^(h -
10)`` approximates ``sqrt(d)``.

Rotation
~~~~~~~~

R has n rows of nine elements, row j holding ``R_j0`` to ``R_j7`` and
``R_j8 = z_j``. Every row starts empty. The rows of ``[A | b]`` are applied
in order i = 0 to m-1, each to the R rows j = 0 to n-1 in order, as follows,
with v the row as it stands.

* When ``v_j = 0`` the step does nothing.
* When R row j is empty, it is loaded: ``R_jk = sat_28(v_k)`` for every k
  when ``v_j > 0``, ``R_jk = sat_28(-v_k)`` when ``v_j < 0``. Row j is no
  longer empty, and row i is consumed, so its remaining steps are not made.
* Otherwise, with ``p = R_jj`` and ``q = v_j``, ``d = p^2 + q^2`` gives ``(y,
  h)``, and ``c = sat_24((p * y + 2^(7 + h)) >> (8 + h))`` and ``s = sat_24((q * y +
  2^(7 + h)) >> (8 + h))``, so c and s carry 22 fraction bits. For every k,
  ``R_jk' = sat_28((c * R_jk + s * v_k + 2^21) >> 22)`` and ``v_k' =
  sat_28((c * v_k - s * R_jk + 2^21) >> 22)``, except that ``v_j' = 0``.

A row that was not consumed adds ``v_8^2`` to the residual sum ``RS`` of the
problem after its last step, and a row whose elements v_0 to v_7 are all zero
adds its ``v_8^2`` without any step. ``RS`` starts at 0 and saturates at
``2^56 - 1``.

Rank
~~~~

The problem is rank-deficient at column f when f is the lowest j < n whose R
row is empty or whose ``R_jj <= EPS << sh``, where ``EPS`` is the client's
``EPSILON`` register sampled when the job is dispatched. Such a problem ends
``RANK_DEF`` with ``FAIL_COL = f``.

Residual norm
~~~~~~~~~~~~~

The internal residual norm ``RN`` is 0 when ``RS = 0``. Otherwise, with ``(y,
h, SQ)`` computed for d = RS, ``RN = min(SQ << (h - 10), 2^27 - 1)`` when h
>= 10 and ``RN = (SQ + 2^(9 - h)) >> (10 - h)`` otherwise.

Returned R, z and residual norm
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let M be the largest of ``RN`` and of ``|R_jk|`` over every element k = 0 to
8 of every R row that is not empty. The output shift q is 0 when ``M <
2^15`` and ``bitlen(M) - 15`` otherwise, and it grows by one when ``rnd_q(M)
> 32767``. An R row that is not empty returns ``sat_16(rnd_q(R_jk))`` for k
from j to n-1 and ``z_j = sat_16(rnd_q(R_j8))``. An empty R row is returned
as zeros. ``RESIDUAL = sat_16(rnd_q(RN))`` and ``R_EXP = q - sh``.

Solution
~~~~~~~~

For a problem with ``OPCODE`` 1 that is not rank-deficient, the block
computes ``(y_j, h_j)`` for ``d = R_jj^2`` of every row j, so ``y_j * 2^(-30
- h_j)`` approximates ``1 / R_jj``. Let ``Z = max_j |R_j8|``. When Z = 0,
``FX = 0`` and every ``X_i = 0``. Otherwise ``FX = 35 + min_j h_j -
bitlen(Z)``, and for i from n-1 down to 0

* ``T_i = sat_76((R_i8 << FX) - sum_{k=i+1}^{n-1} R_ik X_k)``,
* ``X_i = sat_48((T_i * y_i + 2^(29 + h_i)) >> (30 + h_i))``.

``X_i * 2^-FX`` approximates x_i in units of the input. With ``XM = max_i
|X_i|``, the output shift qx is 0 when ``XM < 2^15`` and ``bitlen(XM) - 15``
otherwise, and it grows by one when ``rnd_qx(XM) > 32767``. The returned
``x_i = sat_16(rnd_qx(X_i))`` and ``X_EXP = qx - FX``.

``FX`` places the estimate ``Z / min_j R_jj`` of the largest ``|x_i|``
between ``2^26`` and ``2^28``. Because ``|x_i| <= sqrt(n) Z / sigma_min(R)``
and ``min_j R_jj >= sigma_min(R)``, the largest ``|X_i|`` stays below
``2^47`` while the condition number of R times ``sqrt(n)`` is below
``2^18``, and it keeps at least 16 significant bits while ``Z / min_j R_jj``
exceeds the largest ``|x_i|`` by less than ``2^11``.

Accuracy of x
~~~~~~~~~~~~~

The following bound holds for every job that ends ``DONE`` with ``OPCODE``
1 and ``SAT`` clear. Let ``R_r`` and ``z_r`` be the returned R and z as real
numbers (times ``2^R_EXP``), ``R_f`` and ``z_f`` the float64 QR
factorization of the same input with a positive diagonal, ``x_f = R_f^-1
z_f`` (which is ``numpy.linalg.lstsq`` of the input), and ``u = 2^(R_EXP -
1)``, half a unit of the returned R. The engine's x is the back
substitution on its internal R and z, which differ from ``R_r`` and ``z_r``
by at most u in every element. With absolute values taken element by
element, define

* ``e_R = |R_r - R_f| + u`` on the upper triangle and ``e_z = |z_r - z_f| +
  u``,
* ``g = |R_f^-1| (e_z + e_R |x_f|) + 2^-20 |x_f| + 2^-FX |R_f^-1| |R_f| 1``,

where the second term covers the 24-bit reciprocals and the third the
rounding of every ``X_i``. Then every returned element satisfies ``|x_i
2^X_EXP - x_f,i| <= g_i + 2^X_EXP``. The bound is first order in the
errors, and the last unit covers the returned rounding, the second-order
terms and the rounding of the float64 reference. ``FX`` is not returned,
so ``2^-FX`` is taken as ``2^X_EXP``, which is at least as large because
``qx`` is at least 0.

Saturation
~~~~~~~~~~

``SAT`` is set when any ``sat_w`` of this section, or the limit ``2^27 - 1``
of ``RN``, changes a value that the job uses. Clipping of ``RS`` at ``2^56 -
1`` does not set it.

Scheduling and AXI traffic
--------------------------

Job tags follow the rule of ``kc_chol`` (Kaposvar-CHOL interface
specification, section "Scheduling and AXI traffic") with 64 tags, at most
48 held by one client. A tag is free again in the cycle the DMA takes the
job's record into its record stage, which holds one record of any client
until the write channel takes it. The record appears on AW one or more
cycles later, so a client can be seen on the ports with up to 49 bound jobs
whose records are not yet on AW, and all clients with 65. Jobs run in 16
slots, and a client's share is counted in issue cycles. Every cycle in which
an operation of a client's job is issued is charged to that client's deficit,
and a descriptor refused before dispatch is charged one issue. The order in
which different jobs' reads and writes appear on AXI is free.

Slots
~~~~~

A client with work that holds fewer than two slots is served first, and its
issue cycles are charged in the same way. A free slot then goes to a client
with credit left, first to one that holds no more slots than its share, which
is 16 times its weight over the sum of the weights of the clients that have
work or hold slots. A client that holds two slots or more above its share
takes a slot only when no other client can. A client whose queue is empty
while it still holds slots keeps its credit. While any enabled client holds
no slot, two slots are kept free, and only a job of a client that holds
none may take them. Jobs of one client are bound in ring order.

Issue cycles
~~~~~~~~~~~~

The block issues at most one operation per cycle, for one of the slots that
have an operation ready. The slot is chosen by the first of these rules that
applies:

#. A slot that has waited 64 cycles is served, the one that has waited
   longest first.
#. A slot whose client holds no other slot is served. Several such slots
   take turns.
#. A client is chosen by weight among the clients with a slot ready, and
   within it the slot whose job is earliest in the client's ring.

Every issue cycle is counted against the weight of its client, whichever
rule granted it. Cycles that any rule grants a client beyond its credit, up
to 127, are deducted from its following rounds, and a charge beyond that is
dropped. The second
rule gives a client at most the issue rate of one slot, because it applies
only while the client holds a single slot. A client that keeps the block
loaded holds two slots or more, so the rule never applies to saturating
clients. The third rule serves first the job whose record holds back the
client's later records.

A job takes one issue cycle for each operation below, so its count follows
from its input and the arithmetic of section "Numerics".

* One for each row of ``[A | b]``, which moves the row into a row context,
  or adds the residual term of a row whose elements of A are all zero.
* One for each step of section "Rotation" with ``v_j`` not zero, which loads
  or rotates an R row. A step with ``v_j = 0`` issues nothing, and a row
  takes no further step once it is consumed or its elements of A are all
  zero.
* One for the residual root, one for the output exponents and n for the
  writeback of R.
* With ``OPCODE`` 1, for a problem that is not rank-deficient, n for the
  reciprocals, n for the back substitution and one for the writeback of x.

When no ``v_j`` of any step is zero, row i takes ``min(i + 1, n)`` steps, so
a problem with m >= n takes ``m + mn - n(n - 1)/2 + n + 2`` issue cycles with
``OPCODE`` 0 and ``2n + 1`` more with ``OPCODE`` 1, for example 270 and 287
for 32 x 8. Zero elements only remove operations, and no job takes more than
``(m + 3)(n + 1)``. A job that ends ``READ_ERR`` issues nothing after its
error is reported.

Weight changes
~~~~~~~~~~~~~~

A new ``WEIGHT`` applies from the next round of the issue arbiter and of the
scheduler, and jobs bound before the write keep their slots until they end.
The issue share settles within 76,000 cycles of the write. While every
enabled client keeps jobs of mixed sizes waiting for a slot, with a memory
that answers in 100 cycles, and the sum of the weights of the clients with
work is at most 16 times the smallest of them, each client's share of the
issue cycles over the 20,000 cycles that follow the settling time of the
last ``WEIGHT`` write, divided by its share of the weights, lies within 0.95
to 1.05. With a larger spread of weights, the two slots of the lightest
client can be served by the age rule alone more often than its weight
allows, so its share can pass its weight. The
settling time and the drain bound are derived in the Kaposvar-CHOL QR engine
architecture, section "Drain and weight changes".

Reads
~~~~~

Every read burst has at most eight beats and never crosses a 256-byte
boundary. At most 16 reads are outstanding, each on its own ``ARID``, and
one of the 16 IDs is used only for descriptor fetches. Read data may return
out of order and interleaved between IDs. Every row of ``[A | b]`` is read
once to compute the shift. The rows from the seventeenth on are read a
second time while the problem is rotated, so a problem of up to 16 rows is
read once.

Writes
~~~~~~

Every write is a single-beat burst (``AWLEN`` 0). Writes of R and x use
``AWID`` 0 and a client's records ``AWID`` 1 + c. The record of a job is
issued only after every data write of that job has had its response.
Records of one client are written in ring order. Write data outside the
strobes is zero.

At most 32 records of one client are outstanding at a time. A further
record of that client waits until one of them has had its response, however
long the subordinate holds the responses. Records of the other clients are
written meanwhile.

Every AXI address range, reads and writes alike, lies inside the window of
the client that owns the request. The block checks each range once, before
any request that uses it, as in ``kc_chol`` (Kaposvar-CHOL interface
specification, section "Scheduling and AXI traffic"). The ring range is
checked when ``ENABLE`` is set and the A, R and x ranges of a job when its
descriptor is parsed, and requests are not checked again when they are
issued.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``RRESP`` SLVERR or DECERR on a read of ``[A | b]``, in the first or
       the second read of the row
     - The job completes with ``READ_ERR``, also when it has been rotating
       for a while. Nothing but its record is written, and its remaining
       beats are accepted and dropped. Other jobs are not affected.
   * - ``BRESP`` SLVERR or DECERR on a write of R or x
     - The job completes with ``WRITE_ERR``. Its other writes are still made.
   * - Descriptor read errors and record write errors
     - As in ``kc_chol`` (section "Errors"): the client halts.

Requests that meet
------------------

The outcomes of the table in the section "Requests that meet" of the
Kaposvar-CHOL interface specification hold for ``kc_qr``, with "a matrix"
read as "a problem", ``EPSILON`` sampled when the job is dispatched and a
``WEIGHT`` write settling as in the section "Weight changes". In addition:

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A job's R or x output overlapping its own rows of ``[A | b]``
     - The result is free. The rows beyond the sixteenth are read twice.
   * - A slot released by one job and bound to the next job in the next
       cycle
     - The new job sees nothing of the old one. Its empty R rows are
       returned as zeros.
   * - A job's x output overlapping its own R output
     - The order of those writes is free.
   * - Rows of ``[A | b]`` that change while their problem runs, written by
       software or by another job
     - R, z, x, the residual norm, the exponents and ``SAT`` of that problem
       are free. It still completes with exactly one record.
