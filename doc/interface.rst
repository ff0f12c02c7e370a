Kaposvar-CHOL interface specification
=====================================

Kaposvar-CHOL factors batches of INT16 symmetric positive-definite matrices of
order 1 to 16 into their Cholesky factors. Four clients share one copy of the
block. Each client owns a descriptor ring in system memory, an address window,
a weight, a pivot threshold and an interrupt line. The block reads descriptors
and matrices through one 256-bit AXI4 manager port, writes the factor, the
diagonal reciprocals and a completion record back through the same port, and
is programmed through a 32-bit APB subordinate port.

This document specifies everything that can be seen at the ports. It is the
reference from which the transaction-level model and the tests are written.

Ports
-----

All ports are synchronous to ``clk_i``. The block has one clock and one
active-low asynchronous reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 333 MHz nominal
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``inst_id_i``
     - in
     - 8
     - Instance number strap, read back in ``INSTANCE``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection, bit 0 is the privileged flag
   * - ``prdata_o``
     - out
     - 32
     - APB read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB completion and error
   * - ``m_axi_aw*_o``, ``m_axi_awready_i``
     - out, in
     - see below
     - AXI4 write address channel
   * - ``m_axi_w*_o``, ``m_axi_wready_i``
     - out, in
     - see below
     - AXI4 write data channel
   * - ``m_axi_b*_i``, ``m_axi_bready_o``
     - in, out
     - see below
     - AXI4 write response channel
   * - ``m_axi_ar*_o``, ``m_axi_arready_i``
     - out, in
     - see below
     - AXI4 read address channel
   * - ``m_axi_r*_i``, ``m_axi_rready_o``
     - in, out
     - see below
     - AXI4 read data channel
   * - ``irq_o``
     - out
     - 4
     - Interrupt line of each client, active high, level

The AXI4 port has 32-bit addresses, 256-bit data and 4-bit IDs. The signals
are ``id``, ``addr``, ``len``, ``size``, ``burst``, ``lock``, ``cache``,
``prot`` and ``qos`` on AW and AR, ``data``, ``strb`` and ``last`` on W,
``id`` and ``resp`` on B, and ``id``, ``data``, ``resp`` and ``last`` on R,
each with the usual valid and ready. Every request has ``size`` 5 (32 bytes),
``burst`` INCR, ``lock`` 0, ``cache`` 0, ``prot`` 0 and ``qos`` 0. Every
address is a multiple of 32 bytes.

Clock and reset
---------------

``rst_ni`` is asserted asynchronously and released through a two-stage
synchronizer inside the block. The registers first change on the third rising
edge of ``clk_i`` after ``rst_ni`` rises. While ``rst_ni`` is low or before
that edge, ``pready_o``, every AXI valid and ready output and every ``irq_o``
bit are low, so no port accepts a transfer while the logic behind it is in
reset. ``pready_o`` is high from that edge on, so an access phase that starts
earlier is completed with wait states and is carried out. An APB access that
starts in the first cycle after ``rst_ni`` rises therefore succeeds.

Reset returns every register to its reset value and disables every client.
Work in flight is discarded and no record is written for it. The system must
reset the AXI interconnect together with the block, because a reset in the
middle of a burst leaves that burst unfinished.

APB and registers
-----------------

The APB port is an APB4 subordinate without wait states from the third rising
edge on. Every access is a full 32-bit word. A write whose ``pstrb_i`` is not
``4'hf`` is refused.

A refused access returns ``pslverr_o`` high and has no effect. A refused read
returns zero. The rules that refuse an access are given in the access column
of the register tables.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4B430100
     - [31:16] block identifier (0x4B43), [15:8] major version (1), [7:0] minor
       version (0), so release 1.0 reads 0x4B430100
   * - 0x004
     - ``INSTANCE``
     - RO
     - strap
     - [7:0] value of ``inst_id_i``
   * - 0x008
     - ``CONFIG``
     - RO
     - 0x04300810
     - [7:0] slots (16), [15:8] dot units built (8, or 4, 2 or 1 in a reduced build), [23:16]
       job tags (48), [31:24] clients (4)
   * - 0x00C
     - ``IRQ_SUMMARY``
     - RO
     - 0
     - [3:0] current level of each ``irq_o`` bit

Writes to read-only registers are refused.

Client registers
~~~~~~~~~~~~~~~~

Client ``c`` (0 to 3) has its registers at ``0x100 + 0x40 * c`` plus the
offset below. "Drained" is the ``DRAINED`` bit of ``STATUS``. "Privileged"
means ``pprot_i[0]`` is set. Any offset in a client block that is not listed,
and any address above 0x1FF or between 0x010 and 0x0FF, is unmapped, and an
access to it is refused.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x04
     - ``STATUS``
     - RO
     - 0x2
     - [0] ``ENABLED``, [1] ``DRAINED``, [2] ``HALTED``, [5:4] ``HALT_CAUSE``
   * - 0x08
     - ``RING_BASE``
     - RW, only while drained
     - 0
     - [31:5] ring address, [4:0] read as zero
   * - 0x0C
     - ``RING_SIZE``
     - RW, only while drained
     - 0
     - [12:0] number of ring entries, 2 to 4096
   * - 0x10
     - ``HEAD``
     - RO
     - 0
     - [11:0] index of the oldest entry whose record is not yet written
   * - 0x14
     - ``TAIL``
     - RW
     - 0
     - [11:0] index one past the last entry given to the block
   * - 0x18
     - ``WIN_BASE``
     - RW, privileged, only while drained
     - 0
     - [31:5] lowest address of the window, [4:0] read as zero
   * - 0x1C
     - ``WIN_LIMIT``
     - RW, privileged, only while drained
     - 0
     - [31:5] first address above the window, [4:0] read as zero
   * - 0x20
     - ``WEIGHT``
     - RW, privileged
     - 1
     - [3:0] scheduling weight, 1 to 15
   * - 0x24
     - ``EPSILON``
     - RW
     - 0
     - [15:0] pivot threshold, unsigned, in units of 2^-8 of one LSB of A
   * - 0x28
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] ``DONE``, [1] ``ERROR``, [2] ``DRAINED``
   * - 0x2C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0] enable of each ``IRQ_STATUS`` bit
   * - 0x30
     - ``FAIL_INDEX``
     - RO
     - 0
     - [11:0] ring index latched when the client halted

The access rules are as follows.

* A write to ``RING_BASE``, ``RING_SIZE``, ``WIN_BASE`` or ``WIN_LIMIT`` while
  the client is not drained is refused.
* A write to ``WIN_BASE``, ``WIN_LIMIT`` or ``WEIGHT`` without the privileged
  flag is refused. Reads need no privilege.
* A write of ``RING_SIZE`` outside 2 to 4096, of ``WEIGHT`` outside 1 to 15,
  or of ``TAIL`` at or above ``RING_SIZE``, is refused. These ranges are
  checked on the whole written word, so ``WEIGHT`` 0x13, ``RING_SIZE``
  0x2005 and ``TAIL`` 0x1003 are refused. Other writes ignore bits outside
  the fields, which read as zero.
* A write of ``CTRL`` with ``ENABLE`` set is refused unless the client is
  drained and the whole ring, ``RING_BASE`` to ``RING_BASE + 32 *
  RING_SIZE``, lies inside the window. A write that sets ``ENABLE`` on a
  client that is already enabled is refused too. A write with ``ENABLE``
  clear is always accepted. With ``RING_SIZE`` 0, as after reset, the ring
  range is empty and nothing is ever fetched.
* A write to ``RING_BASE`` or ``RING_SIZE`` sets ``HEAD``, ``TAIL`` and the
  fetch and dispatch positions to 0, sets the phase to 1, and clears
  ``HALTED``, ``HALT_CAUSE`` and ``FAIL_INDEX``.
* A write of 1 to a bit of ``IRQ_STATUS`` clears it.

``STATUS.DRAINED`` is 1 when the client is not enabled and nothing of the
client is outstanding in the block: no descriptor fetch, no dispatched job and
no record write. It is 1 after reset. ``STATUS.ENABLED`` reads ``CTRL.ENABLE``.

``IRQ_STATUS.DONE`` is set when a record write response of the client
returns, ``ERROR`` when the client halts, and ``DRAINED`` when the client
becomes drained after being enabled.

``irq_o[c]`` is high while any bit of client ``c``'s ``IRQ_STATUS`` is set
together with its bit in ``IRQ_ENABLE``.

The hardware changes a client's state on the rising edges of ``clk_i`` given
below. Edge 0 is the edge of the AXI handshake or the edge that completes the
APB access, and edge k is the k-th rising edge after it.

.. list-table::
   :header-rows: 1

   * - Event
     - Edge
     - Change
   * - Accepted APB write
     - 0
     - The register takes the written value, with the effects given in the
       access rules. A write of ``CTRL`` with ``ENABLE`` clear stops the
       client (section "Disable and drain").
   * - B handshake of a record
     - 1
     - ``HEAD`` advances and ``IRQ_STATUS.DONE`` is set.
   * - B handshake of a record with ``BRESP`` SLVERR or DECERR, client not
       halted
     - 1
     - In addition, ``ENABLE`` is cleared, and ``HALTED``, ``HALT_CAUSE`` 2,
       ``FAIL_INDEX`` and ``IRQ_STATUS.ERROR`` are set.
   * - R handshake of a descriptor beat with ``RRESP`` SLVERR or DECERR,
       ``ENABLE`` still set after edge 2
     - 3
     - ``ENABLE`` is cleared, and ``HALTED``, ``HALT_CAUSE`` 1,
       ``FAIL_INDEX`` and ``IRQ_STATUS.ERROR`` are set.
   * - The client becomes drained
     - section "Disable and drain"
     - ``STATUS.DRAINED`` and ``IRQ_STATUS.DRAINED`` are set.

Rings, descriptors and records
------------------------------

Ring protocol
~~~~~~~~~~~~~

A ring is an array of ``RING_SIZE`` entries of 32 bytes at ``RING_BASE``.
Software writes descriptors into the entries from ``TAIL`` on and then writes
``TAIL`` with the index one past the last new entry, modulo ``RING_SIZE``.
The entries from ``HEAD`` up to, not including, ``TAIL`` belong to the block.
Software must keep at least one entry free, so ``TAIL`` never catches up with
``HEAD`` from behind. The ring is empty when ``HEAD`` equals ``TAIL``. A
``TAIL`` write that moves ``TAIL`` backwards past entries the block has
already fetched is a software error, after which the block may fetch and
execute any entry of the ring.

While the client is enabled, the block reads the entries from its fetch
position up to ``TAIL`` into a 16-entry prefetch queue. It reads in bursts of
up to eight entries that never cross a 256-byte boundary or the end of the
ring, one read at a time, and it starts a new read when at least eight entries
of the queue are free. Descriptors are dispatched from the queue in ring order.

When a job is complete, its 32-byte record is written over its own ring
entry. Records of one client are written in ring order. ``HEAD`` advances by
one for each record whose write response has returned, and never past a record
whose response has not returned.

The block keeps a phase bit per client. It is 1 after a write to ``RING_BASE``
or ``RING_SIZE`` and toggles each time the ring position wraps from
``RING_SIZE - 1`` to 0. Each record carries the phase of the pass through the
ring in which its entry lies, so the records of the first pass carry 1, those
of the second pass 0, and so on, also when prefetched entries were dropped by
a disable or a halt and fetched again. Software that zeroes its ring
before use can poll the phase bit of the entry it is waiting for.

Descriptor
~~~~~~~~~~

A descriptor is eight little-endian 32-bit words. Words 5 to 7 are ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [3:0]
     - ``OPCODE``
     - 0 factor, 1 factor and solve, other values invalid
   * - 0
     - [12:8]
     - ``ORDER``
     - Matrix order n, 1 to 16
   * - 0
     - [19:16]
     - ``AFRAC``
     - Fraction bits f of A, even, 0 to 14
   * - 0
     - [22:20]
     - ``NRHS``
     - Number of right-hand sides of a solve, 1 to 4
   * - 0
     - [27:24]
     - ``BFRAC``
     - Fraction bits of the right-hand sides of a solve
   * - 1
     - [15:0]
     - ``USER_TAG``
     - Copied into the record
   * - 2
     - [31:0]
     - ``A_ADDR``
     - Address of the packed A
   * - 3
     - [31:0]
     - ``L_ADDR``
     - Address of the packed L and the reciprocals
   * - 4
     - [31:0]
     - ``B_ADDR``
     - Address of the right-hand sides of a solve

The other bits of word 0 and the upper half of word 1 are ignored.

A descriptor is invalid, and completes with ``BAD_DESC`` without any AXI
request, when any of the following holds: ``OPCODE`` is above 1, ``ORDER`` is
0 or above 16, ``AFRAC`` is odd or above 14, or ``A_ADDR`` or ``L_ADDR`` is not
a multiple of 32. With ``OPCODE`` 1 it is also invalid when ``NRHS`` is 0 or
above 4 or ``B_ADDR`` is not a multiple of 32. ``BFRAC`` may take any value
from 0 to 15. ``NRHS``, ``BFRAC`` and ``B_ADDR`` are ignored with ``OPCODE`` 0.

A valid descriptor completes with ``WINDOW_ERR`` without any AXI request when
one of its ranges is not inside the client's window. The A range is ``A_ADDR``
to ``A_ADDR + n(n+1)``, and the L range is ``L_ADDR`` to ``L_ADDR + R + 4n``,
where ``R`` is ``n(n+1)`` rounded up to a multiple of 32. With ``OPCODE`` 1
the B range ``B_ADDR`` to ``B_ADDR + 32 * NRHS`` is checked as well. A range ``[a, b)``
is inside the window when ``a >= WIN_BASE`` and ``b <= WIN_LIMIT``, computed
without overflow.

Completion record
~~~~~~~~~~~~~~~~~

The record is written with one 32-byte single-beat write over the job's ring
entry, all strobes set. Words 2 to 7 are written as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [0]
     - ``PHASE``
     - Phase bit of the ring pass
   * - 0
     - [6:4]
     - ``STATUS``
     - 0 ``DONE``, 1 ``NOT_PD``, 2 ``READ_ERR``, 3 ``WRITE_ERR``, 4 ``WINDOW_ERR``, 5 ``BAD_DESC``
   * - 0
     - [7]
     - ``SAT``
     - An element of L or a reciprocal was saturated
   * - 0
     - [11:8]
     - ``FAIL_COL``
     - Column whose pivot failed, valid with ``NOT_PD``, otherwise 0
   * - 0
     - [20:16]
     - ``LFRAC``
     - Fraction bits of the returned L, 15 - s + f/2
   * - 1
     - [15:0]
     - ``USER_TAG``
     - Copied from the descriptor
   * - 1
     - [23:16]
     - ``XFRAC``
     - Fraction bits of the returned x of a solve, signed, ``BFRAC + 2s - f - 12``

All other bits are zero. ``SAT``, ``LFRAC`` and ``XFRAC`` are zero for
``READ_ERR``, ``WINDOW_ERR`` and ``BAD_DESC``, and ``XFRAC`` is zero for
``OPCODE`` 0. ``SAT`` is set when any internal element of
L or of a solve, as defined under numerics, was clipped by a saturation, or
when any element written to memory was clipped to INT16.

When a job fails for more than one reason, the status is the first that
applies in this order: ``BAD_DESC``, ``WINDOW_ERR``, ``READ_ERR``,
``WRITE_ERR``, ``NOT_PD``, ``DONE``.

Memory layouts
--------------

A is the packed lower triangle of an n by n matrix in row-major order:
element (i, k), k <= i, is the INT16 at byte ``A_ADDR + i(i+1) + 2k``, little
endian. A has ``n(n+1)/2`` elements. The block reads whole 32-byte beats
covering ``A_ADDR`` to ``A_ADDR + n(n+1)`` rounded up to 32 bytes, and ignores
the bytes past the triangle.

L is written in the same packed layout at ``L_ADDR``. The reciprocal of
diagonal j is the 32-bit word at ``L_ADDR + R + 4j``, where ``R`` is
``n(n+1)`` rounded up to a multiple of 32. Every write carries byte strobes
that cover only bytes of L and of the reciprocals, so every other byte of
memory is left unchanged. A job that ends ``NOT_PD`` at column j writes rows 0
to j-1 of L and nothing else. A job that ends ``READ_ERR``, ``WINDOW_ERR`` or
``BAD_DESC`` writes nothing but its record.

Numerics
--------

Notation
~~~~~~~~

All quantities are integers. ``a >> k`` is an arithmetic shift right, which
rounds toward minus infinity, and ``a << k`` is exact. ``sat_w(x)`` clips x to
the signed range ``-2^(w-1)`` to ``2^(w-1) - 1``. ``bitlen(x)`` is the number
of bits of a positive x, so ``bitlen(1) = 1``. A is the array of INT16 input
elements a_ik and f its fraction bits, so the real matrix is ``a / 2^f``.

Scale of the matrix
~~~~~~~~~~~~~~~~~~~

The shift s of a matrix is ``ceil(bitlen(max(D, 1)) / 2)``, where D is the
largest diagonal element of A as a signed value, so s lies from 1 to 8. The
returned L has ``LFRAC = 15 - s + f/2`` fraction bits. For an SPD input every
element of the returned L then fits INT16.

Inside the block every element of L is held as a 20-bit signed value with four
fraction bits more than the returned L, written L' below. Elements of A enter
the arithmetic aligned to 48 bits as ``al(a) = sat_48(a << (38 - 2s))``.

Factorization
~~~~~~~~~~~~~

The pivots d_j, the residuals r_ij and the internal factor L' are computed as
follows, for columns j from 0 to n-1 in order. Sums are exact.

* ``d_0 = al(a_00)``.
* For j >= 1, ``p_j = sat_48(al(a_jj) - sum_{k<j-1} L'_jk^2)`` and ``d_j =
  sat_48(p_j - L'_j,j-1^2)``.
* The pivot test passes when ``d_j > EPS << (30 - 2s)``, where ``EPS`` is the
  client's ``EPSILON`` register sampled when the matrix enters its slot. A
  pivot that fails ends the job with ``NOT_PD`` and ``FAIL_COL = j``, and
  nothing of column j or later is computed or written.
* The square-root unit, below, takes d_j and returns ``(RCP_j, SQ_j, h_j)``.
* ``L'_jj`` is ``min(SQ_j << (h_j - 10), 2^19 - 1)`` when ``h_j >= 10`` and
  ``min((SQ_j + 2^(9 - h_j)) >> (10 - h_j), 2^19 - 1)`` otherwise.
* For every row i from j+1 to n-1, ``r_ij = sat_48(al(a_ij) - sum_{k<j} L'_ik
  L'_jk)``.
* With ``q = h_j + 4``, the window ``w_ij`` is ``sat_24(r_ij >> q)`` when q >=
  0 and ``sat_24(r_ij << -q)`` when q < 0.
* ``L'_ij = sat_20((w_ij * RCP_j + 2^20) >> 21)``.

The returned element is ``L_ik = sat_16((L'_ik + 8) >> 4)`` for k <= i.

Square-root unit
~~~~~~~~~~~~~~~~

For a pivot d >= 1, let b = ``bitlen(d)`` and ``E = b - 16`` when b is even,
``E = b - 15`` when b is odd. The mantissa m is ``d << -E`` when E <= 0 and
``(d + 2^(E-1)) >> E`` when E > 0. When that rounding gives ``m = 2^16``, m
becomes ``2^14`` and E grows by 2. Then m lies from ``2^14`` to ``2^16 - 1``
and ``h = E / 2``.

The seed table has entries ``T[i] = floor(2^10 * sqrt(128 / (i + 0.5)) +
0.5)`` for i from 32 to 127, computed in double precision. With ``y0 = T[m
>> 9]``, the two Newton steps are

* ``t0 = (m * y0 * y0) >> 16``, ``y1 = (y0 * (3 * 2^20 - t0)) >> 15``,
* ``t1 = (m * ((y1 * y1) >> 2)) >> 16``, ``y2 = (y1 * (3 * 2^30 - t1)) >>
  19``,

and the outputs are ``RCP = min((y2 + 2^10) >> 11, 2^18 - 1)``, ``SQ =
min((m * y2 + 2^25) >> 26, 2^18 - 1)`` and h. ``RCP * 2^-17`` approximates
``1/sqrt(m * 2^-16)`` and ``SQ * 2^-18`` approximates ``sqrt(m * 2^-16)``,
each within one unit of its last place for every m.

Reciprocals in memory
~~~~~~~~~~~~~~~~~~~~~

The word written for diagonal j holds ``RCP_j`` in bits [17:0] and the signed
exponent ``X_j = f/2 - s - h_j - 6`` in bits [31:24]. Bits [23:18] are zero.
``RCP_j * 2^X_j`` approximates the reciprocal of the real value of diagonal
element j of L.

Saturation
~~~~~~~~~~

``SAT`` is set when ``L'_jj`` was clipped at ``2^19 - 1``, when ``sat_24`` or
``sat_20`` clipped any ``w_ij`` or ``L'_ij``, or when ``sat_16`` clipped a
returned element. Clipping by ``sat_48`` and ``RCP`` or ``SQ`` reaching their
limits do not set it. None of these can occur for an SPD input whose pivots
pass, apart from ``RCP`` reaching its limit when m is exactly ``2^14``. For a
job that ends ``NOT_PD`` at column j, the clips of ``L'`` count in every
column below j, also in rows that are not returned, while ``sat_16`` counts
only for the returned rows 0 to j-1.

Scheduling and AXI traffic
--------------------------

Each dispatched job takes a job tag. There are 48 tags and a client holds at
most 40. A client may take a tag only while the free tags left after taking
it still number at least the sum, over the other clients, of ``2 - h`` for
every client that holds h < 2 tags. A tag is free again in the cycle the DMA
takes the job's record. Up to five records of all clients then wait in the
DMA before their address is on AW, so a client can be seen on the ports with
up to 45 dispatched jobs whose records are not yet on AW, and all clients
with 53. Jobs run in up to 16 slots, and jobs of all clients share the slots
and the dot units by weight. A client's share of the dot units is counted in
issue cycles. A build with fewer than eight dot units issues a column in
several passes, and every pass counts as one issue cycle. The results of a
job (L, reciprocals, solutions, ``SAT``, status and the ``NOT_PD`` column)
are identical for every dot-unit count, and only the timing differs. The order in which different jobs' reads
and writes appear on AXI is free.

Reads
~~~~~

Every read burst has at most eight beats and never crosses a 256-byte
boundary. At most 16 reads are outstanding, each on its own ``ARID``. Read
data may return out of order and interleaved between IDs.

Writes
~~~~~~

Every write is a single-beat burst (``AWLEN`` 0). Writes of L and of the
reciprocals use ``AWID`` 0. Packed L is written as whole 32-byte lines, line
b at ``L_ADDR + 32b`` with strobes on its first c bytes, where c is 32 for
every line but the last, each line exactly once. A job whose L has no bytes
(``NOT_PD`` at column 0) makes no L write. The reciprocals are written as one
beat at ``L_ADDR + R`` and, for n > 8, a second at ``L_ADDR + R + 32``. Write
data outside the strobes is zero. A client's records use ``AWID`` 1 + c. The block
never issues the record of a job before every data write of that job has had
its response. Write responses may return in any order between IDs and in
order within one ID, as AXI4 requires. Up to 128 writes may be outstanding.

Every AXI address range, reads and writes alike, lies inside the window of
the client that owns the request. The block checks each range once, before
any request that uses it. The ring range is checked when ``ENABLE`` is set,
and the A, L and B ranges of a job when its descriptor is parsed. Requests
are not checked again when they are issued. The earlier check still holds at
that point, because ``RING_BASE``, ``RING_SIZE``, ``WIN_BASE`` and
``WIN_LIMIT`` can only be written while the client is drained. A drained
client has no descriptor fetch pending or in flight, no job holding a tag and
no record pending, and therefore no request outstanding or waiting to be
issued. A burst rounds its range up to whole 32-byte beats, which stay inside
the window because the window limits and the range addresses are multiples
of 32.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``RRESP`` SLVERR or DECERR on a read of A or of the right-hand sides
     - The job completes with ``READ_ERR``. Its remaining beats are accepted
       and dropped. Nothing else is affected.
   * - ``BRESP`` SLVERR or DECERR on a write of L, a reciprocal or a solution
     - The job completes with ``WRITE_ERR``. Its other writes are still made.
   * - ``RRESP`` SLVERR or DECERR on a descriptor read
     - The client halts with ``HALT_CAUSE`` 1 and ``FAIL_INDEX`` set to the
       first entry of the failed read. No descriptor of that read is
       dispatched, because the entries of a read are held back until its last
       beat has returned without error.
   * - ``BRESP`` SLVERR or DECERR on a record
     - The client halts with ``HALT_CAUSE`` 2 and ``FAIL_INDEX`` set to the
       entry of the first failed record.

A halt clears ``CTRL.ENABLE`` and sets ``HALTED`` and ``IRQ_STATUS.ERROR`` on
the edge given in section "Client registers". It stops the client as a disable
does, with the edge of the halt as the edge of the stop (section "Disable and
drain"). ``HEAD`` advances over every record whose response returns, failed or
not. Software can then reconfigure the client and set ``ENABLE`` again, which
clears ``HALTED`` and ``HALT_CAUSE`` and restarts fetching at the first entry
that was not dispatched. ``FAIL_INDEX`` keeps its value until the ring is
reconfigured. A descriptor read error on a client that is no longer enabled
is dropped and does not halt it, and a record error on a client that is
already halted keeps the first cause and index. Other clients are not
affected.

Disable and drain
-----------------

A write of ``CTRL`` with ``ENABLE`` clear stops the client, and so does a
halt. The edge of the stop is the edge on which ``ENABLE`` falls, which is the
edge that completes the write or the edge of the halt. From that edge on the
client fetches and dispatches nothing. Every descriptor that was not dispatched
by then is dropped, also one whose beats are still to come. A descriptor
dispatched in the cycle that ends on the edge of the stop is kept. Dispatched
jobs run to completion and write their records.

No descriptor read of the client rises on AR after the edge of the stop, and
one already on AR completes with its beats dropped. A read granted to AR in
the cycle that ends on the edge of the stop rises on AR on that edge and is
completed in this way.

``DRAINED`` and ``IRQ_STATUS.DRAINED`` are set on the latest of these edges
that applies:

* the edge of the stop, or the edge after it when a descriptor read of the
  client was waiting for AR in the register file's request stage or in the
  DMA,
* the second edge after the B handshake of the client's last record,
* the third edge after the R handshake of the last beat of a descriptor read
  that was on AR.

Setting ``ENABLE`` again restarts fetching at the first entry that was not
dispatched, with the current ``TAIL``.

While the other clients keep the block fully loaded, a job of a stopped client
that holds a slot releases it within 2,048 cycles (16,384 / D in a build with
D dot units) of the later of the edge of the stop and the cycle it entered the
slot. The cycles in which one of the client's reads or writes is outstanding
at the memory (from the address handshake to the last read beat or the write
response) are not counted. A job enters its slot after the last read beat of
its A and, for a solve, of its right-hand sides, and it leaves the slot before
its record rises on AW, but neither point can be seen at the ports. No bound is
given for the whole drain, because a job can wait for a slot that jobs of
other clients hold. The client is drained when every job it had dispatched,
up to 40, has written its record, so the drain time grows with their number.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB write of 1 to an ``IRQ_STATUS`` bit that completes on the edge on
       which the hardware sets the bit
     - The bit stays set.
   * - APB write of ``TAIL`` and a descriptor fetch decision in one cycle
     - The fetch uses the old ``TAIL``, and the new value is seen in the next cycle.
   * - APB read that completes on the edge on which the hardware changes the
       register, such as ``HEAD`` one edge after a record's B handshake
     - The read returns the value before that edge.
   * - Disable write and a dispatch of that client in one cycle
     - The dispatch wins and the job runs to completion.
   * - Write of ``EPSILON`` while jobs of that client run
     - Each matrix uses the value sampled when it entered its slot.
   * - Write of ``WEIGHT`` while jobs run
     - The new weight applies from the next scheduling round.
   * - Two clients' jobs ready for dispatch in one cycle
     - The order is free within the weights and guarantees.
   * - A write that receives SLVERR or DECERR
     - Whether its bytes reached memory is the memory's choice. The block
       only reports the error.
   * - Writes of two jobs to overlapping memory
     - The order between them is free. Software must not overlap the outputs of
       jobs in flight.
   * - A job's right-hand sides overlapping its own L or reciprocals
     - The order of those writes is free.
   * - A job reading A or b from the output of a job still in flight, or a
       job's output overlapping ring entries not yet fetched
     - The result is free. Software must wait for a job's record before it
       reuses that job's output.

Factor and solve
----------------

A descriptor with ``OPCODE`` 1 factors A exactly as with ``OPCODE`` 0 and
then solves ``A x = b`` for ``NRHS`` right-hand sides on the same slot, first
``L y = b`` by forward substitution and then ``L^T x = y`` by back
substitution. L and the reciprocals are written as for ``OPCODE`` 0, and every
solution x is written over its own right-hand side b.

Right-hand sides in memory
~~~~~~~~~~~~~~~~~~~~~~~~~~

Right-hand side k, from 0 to ``NRHS - 1``, is one 32-byte beat at ``B_ADDR +
32k``. Its element i, for i from 0 to n-1, is the INT16 at ``B_ADDR + 32k +
2i``, little endian, with ``BFRAC`` fraction bits, so the real value is ``b /
2^BFRAC``. The block reads the ``NRHS`` beats in bursts that never cross a
256-byte boundary and ignores the bytes past element n-1.

Solution k is written as a single-beat write to ``B_ADDR + 32k`` whose strobes
cover bytes 0 to 2n-1 of the beat, so the rest of the beat is left unchanged.
Element i is the INT16 x_ki with ``XFRAC`` fraction bits. The writes use
``AWID`` 0 like those of L, and the record is issued only after all of them
have had their responses.

Numerics of the solve
~~~~~~~~~~~~~~~~~~~~~

The notation is that of the factorization. For column i, ``q_i = h_i + 4`` and
the row scale of a 48-bit value r is

* ``w = sat_24(r >> q_i)`` when ``q_i >= 0`` and ``sat_24(r << -q_i)`` otherwise,
* ``scale_i(r) = sat_20((w * RCP_i + 2^20) >> 21)``,

which is the operation that gives ``L'_ij`` from ``r_ij`` with the reciprocal
of column i. For every right-hand side k the block computes 20-bit values
y'_ki and x'_ki as follows. Sums are exact.

* Forward, for i from 0 to n-1: ``y'_ki = scale_i(sat_48((b_ki << 15) -
  sum_{m<i} L'_im y'_km))``.
* Back, for i from n-1 down to 0: ``x'_ki = scale_i(sat_48((y'_ki << 15) -
  sum_{m>i} L'_mi x'_km))``.
* The returned element is ``x_ki = sat_16((x'_ki + 8) >> 4)``.

The alignment by 15 bits does not depend on s, f or ``BFRAC``. Internally
y' has ``BFRAC + s - f/2 - 4`` fraction bits and x' has ``BFRAC + 2s - f - 8``,
so the returned x has ``XFRAC = BFRAC + 2s - f - 12`` fraction bits. ``XFRAC``
lies from -24 to 19 and is reported in word 1 of the record.

The format leaves 8 bits of headroom for y' and 12 bits for x' relative to
the scaled system ``Â = A * 2^(f - 2s)``, ``b̂ = b * 2^-15``, whose largest
diagonal element lies from 1/4 to 1. No clip occurs when ``||Â^-1||_2
||b̂||_2 < 2^12`` and ``||L̂^-1||_2 ||b̂||_2 < 2^8``, where ``L̂`` is the
factor of Â. A system with condition number 1,000 and full-scale b can
exceed the first limit, and its clipped elements are flagged by ``SAT``.

Saturation
~~~~~~~~~~

``SAT`` is also set when ``sat_24`` or ``sat_20`` clipped a w or a value of
y' or x', or when ``sat_16`` clipped a returned x_ki. Clipping by ``sat_48``
cannot occur in the solve.

Failures
~~~~~~~~

A job whose factorization ends ``NOT_PD`` writes the rows of L as for
``OPCODE`` 0 and nothing else, so the right-hand sides are left unchanged.
A read error on A or on the right-hand sides ends the job with ``READ_ERR``
and nothing but the record is written. A write error on any data write,
solutions included, ends the job with ``WRITE_ERR``.

Accuracy against a floating-point solve
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following bound holds for every job that ends ``DONE`` with ``SAT``
clear. Let L_r be the returned L as real numbers (``L * 2^-LFRAC``), b_r the
real right-hand side and ``ỹ = L_r^-1 b_r``, ``x̃ = L_r^-T ỹ`` the exact
solves on the returned factor. Define

* ``u = 2^-(LFRAC + 1)``, half a unit of the returned L,
* the lower triangular matrix E with ``E_im = u`` for m < i and ``E_ii = u +
  2^-14 L_r,ii``, which covers the four extra bits of L' and the difference
  between ``RCP_i`` and the returned diagonal,
* ``D = diag(L_r)``, and the step errors ``e_y = (5/8) 2^-(BFRAC + s - f/2 -
  4)`` and ``e_x = (5/8) 2^-(XFRAC + 4)``, which are the rounding of the scale
  plus the truncation of w,
* ``g_y = |L_r^-1| (E |ỹ| + D e_y)`` and ``g_x = |L_r^-T| (g_y + E^T |x̃| + D
  e_x)``, with absolute values taken element by element.

Then every returned element satisfies ``|x_ki - 2^XFRAC x̃_ki| <= 2^XFRAC
g_x,i + 1``. The bound is first order in the errors, and the last unit
covers the returned rounding, the second-order terms and the rounding of a
float64 reference.

Timing
~~~~~~

The solve starts when the last column of L has been written. It adds 2n
steps, each a single issue that reads the slot once and computes one 16-lane
dot product per right-hand side, and ``NRHS`` reads of the slot for the
solution beats. A build with D dot units issues each step in
``ceil(NRHS / D)`` passes. The scheduler charges a solve job ``3n - 1``
issues against the client's deficit, ``n - 1`` for the factorization and 2n
for the solve, whatever the dot-unit count.
