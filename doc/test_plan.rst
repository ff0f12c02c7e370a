Kaposvar-CHOL top-level test plan
=================================

The top-level tests drive ``kc_chol`` through its APB and AXI ports only and
compare everything the block writes with a transaction-level reference model.
The model and the expected values are derived from the Kaposvar-CHOL
interface specification alone.

Testbench
---------

``dv/tb/kc_chol_tb.sv`` instantiates ``kc_chol`` and gives its ports the names
that cocotbext-axi and cocotbext-apb expect (``m_axi_*`` and ``s_apb_*``). The
Python environment in ``dv/tests/kc_env.py`` contains the following parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Function
   * - Clock and reset
     - 3 ns clock on ``clk``. ``rst_ni`` is held low for 8 cycles at the start
       of every test.
   * - Memory
     - 256 KiB at 0x4000_0000, filled with seeded random bytes. AW, W and AR
       are received with the cocotbext-axi channel sinks, B and R are sent with
       its channel sources. Every read and every write is answered 100 cycles
       after it was accepted. Every channel has seeded random backpressure
       that stalls about 30 % of cycles. When several responses are due, the
       memory picks one ID at random for each R beat and each B response,
       so read bursts of different IDs interleave and write responses of
       different IDs overtake each other. Each ID stays in order. A test
       can have the memory drive B itself, which presents a response in the
       cycle after the handshake that completed its write, one cycle earlier
       than the channel source can.
   * - Register port
     - The cocotbext-apb host drives the accesses. A separate monitor samples
       ``pslverr`` and ``prdata`` in the completing cycle, and both are compared
       with the register model.
   * - Bus monitor
     - Checks every AXI handshake, as listed under checks.
   * - Client driver
     - Programs a client, writes descriptors into its ring, writes ``TAIL``,
       polls ``HEAD`` every 20 cycles and checks each record as ``HEAD``
       passes it.

A test that makes no progress fails with a message. ``HEAD`` must advance
within 3,000 cycles, a drain must finish within 4,000 cycles, and every test
has a simulation-time limit in its decorator.

Reference model
---------------

``dv/model/kc_model.py`` holds the integer arithmetic of the numerics section
(pivots, square-root unit, internal 20-bit factor, rounding to INT16, the
reciprocal words and the ``SAT`` rules), the descriptor checks, the record
format, the memory layouts and a register model with the reset values and
access rules. ``run_job`` returns the status, the record fields and the exact
set of bytes a descriptor is expected to write.

``dv/model/check_model.py`` checks the model itself and runs without a
simulator:

.. code-block:: sh

   build/venv/bin/python dv/model/check_model.py --seed 1 --count 400

It compares ``RCP`` and ``SQ`` with float64 for every mantissa from 2^14 to
2^16 - 1 (at most one unit of error), the pivot normalization with random
pivots, and L and the reciprocals with ``numpy.linalg.cholesky`` on random
SPD matrices of every order and fraction width (L within 3 LSB, reciprocals
within 2^-15 relative). It also checks that a negative diagonal fails no
later than its own column.

Random matrices
---------------

``random_spd`` in the model builds ``B B^T + n * spread * I`` from a
standard normal ``B``, scales it so that the largest diagonal equals
``diagonal_max`` and rounds it to INT16. ``diagonal_max`` is drawn
log-uniformly from 2 to 32767 unless a test fixes it, and ``spread`` from 0.2
to 1.0. A matrix is used as a good matrix only when its smallest eigenvalue
exceeds 0.25 and the model factors it with ``DONE``.

A matrix that fails at column j is made from a good matrix whose largest
diagonal is moved to row 0. ``a_jj`` is then lowered by the number of LSBs
that the model's pivot ``d_j`` holds, plus a margin of 0 to 2, so that the
pivot ends just below zero (or just below the ``EPSILON`` threshold) while
the shift s and the earlier columns stay unchanged.

Every random choice comes from ``numpy.random.default_rng(seed)`` with the
seed of the test, and the backpressure generators are seeded from the same
value.

Checks
------

The following checks are made in every test.

* Every record word is compared with the model when ``HEAD`` passes its
  entry. ``HEAD`` must not pass a record whose write response has not
  returned.
* Every element of L and every reciprocal word is compared with the model.
  At the end of the test the whole memory is compared with the initial
  contents plus the expected writes, so a byte written outside L, the
  reciprocals and the records fails the test.
* Every AXI request has ``size`` 5, ``burst`` INCR, ``lock``, ``cache``,
  ``prot`` and ``qos`` zero, a 32-byte aligned address and a range inside a
  configured window. Reads have at most eight beats, do not cross 256 bytes,
  use a free ``ARID`` and are at most 16 outstanding. Writes have ``AWLEN``
  0, ``wlast`` set, are at most 128 outstanding and use ``AWID`` 0 for data
  and 1 + c for records.
* A record is written with all strobes set, inside its own ring, and only
  after every data write of its job has had its response.
* A write response comes in a later cycle than both the AW handshake and the
  W handshake of the last beat of its write. The nth last beat on W belongs
  to the nth AW handshake.
* Valid and payload are held on AW and AR until ready.
* While ``rst_ni`` is low, ``pready_o``, the AXI valid and ready outputs and
  ``irq_o`` are low.
* No AXI request touches the A or L range of a descriptor that must end with
  ``BAD_DESC`` or ``WINDOW_ERR``.

The concurrent assertions of the RTL (``KC_ASSERT``) run in every simulation.
The simulator reports a failed assertion as a line ``ERROR: <file>:<line>:
<scope>: <name>`` followed by a ``Scope:`` line, lets the run finish and then
exits with status 1, while cocotb still records the test as passed in
``results.xml``. The make targets therefore fail on the simulator's exit
status, and the soak also reads the assertion lines from the log.

Tests
-----

All tests are in ``dv/tests/test_kc_chol.py`` and use client 0 with a window
that covers the test memory, except where noted.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Stimulus
   * - ``test_registers``
     - 11
     - Reset values of every register (``INSTANCE`` strap 0x5A). Reads and
       writes of unmapped addresses and writes of read-only registers.
       Partial strobes, the privileged registers with and without
       ``pprot[0]``, the value ranges of ``RING_SIZE``, ``WEIGHT`` and
       ``TAIL``, field masks, and the restart of ``HEAD`` and ``TAIL`` by ring
       writes. For each client, ``ENABLE`` is refused while the ring is
       outside the window and accepted when it ends exactly at
       ``WIN_LIMIT``. A second enable and the ring and window writes are
       refused while enabled. After a disable the client must drain and set
       ``IRQ_STATUS.DRAINED``, and ``irq_o`` and ``IRQ_SUMMARY`` must follow
       ``IRQ_ENABLE`` and the write-one-to-clear.
   * - ``test_every_order``
     - 21
     - One matrix of each order 1 to 16, one at a time, with random ``AFRAC``.
   * - ``test_mixed_batch``
     - 31
     - 72 matrices of random order in a ring of 32 entries, refilled as
       records return, so the slots are reused and the ring wraps twice. Every
       fifth descriptor carries random values in the ignored fields, and
       ``TAIL`` is written after random groups of one to eight entries.
       Records of both phases must be seen, and ``irq_o[0]`` must follow
       ``IRQ_STATUS.DONE``.
   * - ``test_order_one``
     - 41
     - Order 1 with ``A_00`` of 1, 32767, 0, -32768, 2, 16384, -1 and 3, with
       ``AFRAC`` 0 and 14. Values of zero and below must end ``NOT_PD`` at
       column 0.
   * - ``test_diagonal_extremes``
     - 51
     - Identity matrices scaled to 32767 and to 1, diagonals alternating
       between 32767 and 1, Kac-Murdock-Szego matrices (rho 0.99 and 0.5)
       at 32767, the second-difference matrix, 2 by 2 matrices at the INT16
       limits, and random SPD matrices with largest diagonal 32767 or 2 to 8,
       each with ``AFRAC`` 0 and 14.
   * - ``test_failures``
     - 61
     - An order-16 matrix that fails only at column 15 in the middle of 12
       good ones, then order-16 matrices that fail at each column 0 to 15,
       then ``EPSILON`` 0x180 with pivots that pass at zero but fail the
       threshold, and a good matrix. The ring is then in its second pass, and
       after a disable and a write of ``RING_SIZE`` the next records must
       start at entry 0 with phase 1.
   * - ``test_disable_in_traffic``
     - 91
     - 40 jobs are posted to a ring of 64 and ``ENABLE`` is cleared after five
       records. The client must drain within the budget with entries left
       over, ``HEAD`` must then stay put, and ``IRQ_STATUS.DRAINED`` must
       raise ``irq_o[0]``. After ``ENABLE`` is set again every remaining
       record must be written.
   * - ``test_disable_at_dispatch``
     - 92
     - Twenty rounds on a ring of 64, without backpressure on R. Each round
       posts one job, waits for the address of its descriptor read and clears
       ``ENABLE`` 92 to 111 cycles later, one more each round, so that one
       round meets the cycle in which the job is dispatched. After the drain
       ``HEAD`` must stand after the job if it was kept and on it otherwise,
       and must stay there. A dropped job must be untouched, and it runs
       after the next enable. Over the rounds the job must be dropped up to
       one delay and kept from the next on.
   * - ``test_reset_in_traffic``
     - 71
     - 24 jobs are posted and ``rst_ni`` falls between clock edges after three
       records. It rises together with the setup phase of a privileged
       ``WIN_BASE`` write, which must complete and take effect. Outputs must
       stay low on the first two edges after the rise, every register must
       read its reset value, and no byte outside the ring and the L ranges of
       the interrupted jobs may change. A clean batch of 20 jobs follows.
   * - ``test_bad_descriptors``
     - 81
     - Opcodes 1, 2 and 15, orders 0, 17 and 31, ``AFRAC`` 1, 13 and 15,
       unaligned ``A_ADDR`` and ``L_ADDR``, ``BAD_DESC`` ahead of
       ``WINDOW_ERR``, A and L ranges that start below or end above the window,
       ranges that wrap past 2^32, and L and A ranges that end exactly at
       ``WIN_LIMIT``. The window is then lowered after a disable and drain,
       and the ring continues.

Cover points
------------

The environment counts the following events and prints them at the end of
every test. The targets are met by the whole run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Target
   * - ``order_1`` to ``order_16``
     - every order factored
   * - ``status_DONE``, ``status_NOT_PD``, ``status_WINDOW_ERR``,
       ``status_BAD_DESC``
     - each seen
   * - ``fail_col_0`` to ``fail_col_15``
     - every column
   * - ``phase_0``, ``phase_1``
     - both phases
   * - ``rcp_limit``
     - a pivot with mantissa 2^14
   * - ``sat``
     - a record with ``SAT`` set, if any matrix reaches it
   * - ``arlen_0`` to ``arlen_7``
     - the read burst lengths the block uses
   * - ``reads_outstanding_16``, ``writes_outstanding_32``
     - the read limit and a deep write queue
   * - ``r_interleaved``
     - read bursts of two IDs interleaved

Every cover property of the RTL (``KC_COVER``) must be hit in the Verilator
run of ``make coverage``, apart from those listed below, which no legal
stimulus can reach. The scheduler's ``sched_slot_reuse_next_cycle_c``, a slot
that is bound again in the cycle after its release, is printed with its count.

Unreachable cover properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` lists the following properties as exceptions and fails if
one of them is hit.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Event
   * - ``done_same_cycle_c``
     - ``kc_sched``
     - the slot release and the write completion of one job in the same cycle
   * - ``store_read_during_write_c``, ``store_recip_read_during_write_c``
     - ``kc_slot_store``
     - a read of a slot, or of its reciprocals, in the cycle of a write to it

The sequencer pushes the end marker of a job into its writeback queue in the
cycle before it reports the slot release. The write completion is reported
when the marker leaves the write response queue, after the writeback queue,
the beat and issue registers of the write side and the completion register,
so it follows the release by at least four cycles.

The dot array writes a slot only in the cycle in which it reports a column or
solve step done (``col_done_with_res_wr_a``). Every read of a slot waits for
the column or step written last: an issue of column j needs column j-1, a
solve step the step before, and the final capture and the solution beats the
last column or step. The sequencer counts the report at the end of the write
cycle, grants the read in the next cycle at the earliest and reads one cycle
after the grant, and the next write to the slot needs the issue that this read
serves. The reciprocals of a slot are read for the reciprocal beats only after
its last column is written, and each reciprocal is written one cycle after its
root returns, before the scale of its column.

None of the three coincidences has logic of its own, so nothing can be
removed for them.

Window of every request
~~~~~~~~~~~~~~~~~~~~~~~

The DMA does not check a request against the window when it issues it. An
earlier release did, and its refusal paths (``desc_refused_c``,
``refuse_waits_c``, ``burst_refused_c``, ``data_refused_c``,
``record_refused_c``) were never hit. The second landing frame done in the
same cycle (``two_frames_done_c``) needed a refused burst as well, so the
read side now keeps a single completion register. Those paths and their
properties were removed, for the following reasons:

* the ring range is checked when ``ENABLE`` is set, and the A, b and L ranges
  when the descriptor is parsed, so a job whose ranges leave the window ends
  ``WINDOW_ERR`` without a request;
* ``RING_BASE``, ``RING_SIZE``, ``WIN_BASE`` and ``WIN_LIMIT`` can only be
  written while the client is drained;
* a drained client has no descriptor fetch pending or in flight, holds no job
  tag and has no record pending, while a descriptor read lasts from the fetch
  request to its last beat, a job makes its reads and data writes while it
  holds its tag, and a record write is pending from its request to its
  response;
* every burst lies inside the range that was checked, because the window
  limit, the ring base and the A, b and L addresses are multiples of 32, so
  rounding a range up to whole beats keeps it in the window.

Assertions keep the invariant checked in every simulation.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - Property
   * - ``ar_window_a``
     - ``kc_dma_rd``
     - every AR burst lies inside the window of its client
   * - ``aw_in_window_a``
     - ``kc_dma_wr``
     - every AW beat lies inside the window of its client
   * - ``window_held_a``
     - ``kc_dma_rd``
     - ``WIN_BASE`` and ``WIN_LIMIT`` of a client do not change while one of
       its descriptor reads or loads waits at the input or is held in the
       unit, up to the AR handshake
   * - ``window_held_a``
     - ``kc_dma_wr``
     - ``WIN_BASE``, ``WIN_LIMIT`` and ``RING_BASE`` of a client do not change
       while one of its writes is held in the unit or one of its records waits
       at the input or is held, up to the AW handshake

Together they show that each request lies in the window the client had when
the request entered the DMA.

Solve tests
-----------

``dv/tests/test_kc_solve.py`` runs the factor-and-solve opcode through the
same environment. The model solves with the integer arithmetic of the
interface specification's section "Numerics of the solve", so every solution, L row, reciprocal and
record is compared bit for bit. Each right-hand-side area is 512 bytes in the
top 64 KiB of memory, and the vectors start at a random beat of it, so some
reads of b cross a 256-byte boundary. Test matrices are built from a random
orthogonal basis and a log-uniform spectrum with a 2-norm condition number
from 1 to 1,000, rounded to INT16 and kept only when the rounded matrix still
meets the bound and factors ``DONE``.

Every clean solve (``DONE`` without ``SAT``) is also compared with
``scipy.linalg.solve_triangular``, forward on the returned L and back on its
transpose in float64, against the accuracy bound of the interface
specification evaluated for that system.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``test_solve_random``
     - 40 solves of every order and 1 to 4 right-hand sides with random
       ``AFRAC`` and ``BFRAC``, at least 80 right-hand sides against SciPy
   * - ``test_solve_mixed``
     - 48 jobs on two clients with weights 1 and 3, solves alternating with
       factor jobs whose solve fields hold random values
   * - ``test_solve_failures``
     - solves failing at the last column (orders 16, 9, 2) and at column 0
       with b unchanged, a read error on b and one on A, a saturating solve
       with ``SAT``, and ``BAD_DESC`` and ``WINDOW_ERR`` from the solve fields
       together with a B range that ends exactly at the window limit
   * - ``test_solve_figures``
     - slot time of an order-16 factor job and of an order-16 solve with four
       right-hand sides on an idle block, and the batch rate of 64 jobs of
       each kind spread over four clients

The figures are printed as ``FIGURE`` lines by ``make test-solve``. Their
values at the current RTL are as follows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Added slot time, order 16, four right-hand sides
     - 420 cycles (1.26 us), 327 cycles for the factorization alone
   * - Batch rate, order-16 factor jobs
     - 17.1 jobs per 1,000 cycles
   * - Batch rate, order-16 solves with four right-hand sides
     - 12.6 jobs per 1,000 cycles

Running
-------

``make test-top`` runs all tests on the simulator and writes
``build/top/results.xml``, which ``dv/check_results.py`` checks. A single
test can be selected with ``EXTRA_ENV=COCOTB_TEST_FILTER=test_order_one``.
``make test-solve`` runs the solve tests into ``build/solve``. READ_ERR,
WRITE_ERR, halts and several clients are covered by the four-client tests, and
the solve opcode by the solve tests.
``make test-arb`` runs the unit testbench of the issue arbiter, which compares
every grant with a cycle model of "Kaposvar-CHOL architecture", section "Issue
arbiter".

Measured targets
----------------

Four test modules measure the throughput, accuracy, fairness and latency
targets of the requirements. Each runs in its own build folder, prints every
figure on a line that starts with ``FIGURE`` (name, value and target), and
fails when a target is missed. Every result is also compared bit-exactly with
the model, as in the functional tests. The helpers are in
``dv/tests/kc_measure.py``.

.. list-table::
   :header-rows: 1

   * - Make target
     - Test
     - Seed
     - Figure
     - Target
   * - ``perf-batch``
     - ``test_kc_perf.test_batch_throughput``
     - 101
     - Cycles from the doorbell to the last record of 64 order-16 matrices
     - 2,000 or fewer
   * - ``accuracy``
     - ``test_kc_accuracy.test_random_accuracy``
     - 401
     - Share of 1,000 matrices whose every element of L is within 2 LSB of
       the float64 factor
     - 99 % or more
   * - ``accuracy``
     - ``test_kc_accuracy.test_write_stalls_full_load``
     - 411
     - Bit-exact results under long write-data stalls
     - no difference
   * - ``fairness``
     - ``test_kc_fairness.test_weighted_issue_share``
     - 201
     - Issue share of each client divided by its weight share
     - 0.95 to 1.05
   * - ``latency``
     - ``test_kc_latency.test_idle_client_latency``
     - 301
     - Latency of an order-16 job from an idle client under load, divided by
       its idle-engine latency
     - 1.5 or less

Observation
~~~~~~~~~~~

A probe samples the following nets inside ``u_kc_chol`` on every rising edge,
together with the AXI and APB handshakes. The nets are used for measurement
only and never decide a functional check.

.. list-table::
   :header-rows: 1

   * - Net
     - Counted as
   * - ``rd_valid``
     - one cycle of the slot-store read port
   * - ``scale_valid``
     - one cycle of the scale lanes
   * - ``root_req_valid``
     - one pivot entering the square-root unit
   * - ``issue_valid``, ``issue[16:13]``
     - one dot-array issue for the slot in bits 16 to 13
   * - ``slot_start_valid``, ``slot_start_ready``, ``slot_start``
     - a matrix of client ``slot_start[41:40]`` entering slot
       ``slot_start[51:48]``, when valid and ready are both high

Each issue is attributed to the client whose matrix last entered the issue's
slot. A slot start and an issue of the same slot in one cycle belong to
different matrices, so the issue is counted before the start is applied.

The doorbell cycle is the cycle in which the access phase of the ``TAIL``
write completes. A job ends in the cycle of the W handshake of its record.
Because every write is a single beat and AXI4 W carries no ID, the nth W beat
is paired with the nth AW handshake, and the record is the beat whose address
was sent on ``AWID`` 1 + c to the job's ring entry. A latency is the
difference of the two cycles. A utilisation is the number of cycles in which
a net or a handshake is high, divided by the length of the interval, both
ends included. Outstanding writes are AW handshakes minus B handshakes.

Memory and load
~~~~~~~~~~~~~~~

The throughput, fairness and latency tests switch off the random
backpressure on all five AXI channels, because their figures are defined
without it. The 100-cycle response latency and the random choice among due
IDs are kept. The accuracy tests keep the standard backpressure.

A saturating client is kept full by a feeder. Every 8 to 32 cycles it reads
``HEAD`` of each client, checks the returned records and L, posts a new
descriptor into every free ring entry and writes ``TAIL``. Each job has its
own buffer for A and L, which is reused once ``HEAD`` has passed its record.
The buffers take 1 KiB, or 640 bytes in the fairness and latency tests, which
keep more jobs in flight. The feeder and the test share one lock for register
accesses. Loaded matrices come from ``good_spd`` of
``dv/tests/kc_stimulus.py``, with orders drawn uniformly from the stated range
and a generator seeded with the pair (test seed, client).

Conditioned matrices
~~~~~~~~~~~~~~~~~~~~

``conditioned_spd`` draws a target condition number log-uniformly from 1 to
1,000 and n eigenvalues log-uniformly between 1 and the target, with the
smallest set to 1 and the largest to the target. It forms ``Q diag(lambda)
Q^T`` with Q from the QR factorization of a standard normal matrix (signs
fixed by the diagonal of R), scales it so that its largest diagonal is a
value drawn log-uniformly from 16 to 32767, and rounds it to INT16. The
rounded matrix is measured again and is drawn anew unless its smallest
eigenvalue is positive, its condition number is at most 1,000 and the model
factors it with ``DONE``. ``AFRAC`` is an even value from 0 to 14. An order-1
matrix is its diagonal element.

Measurements
~~~~~~~~~~~~

``test_batch_throughput`` writes 64 order-16 matrices with random ``AFRAC``
into a ring of 128 entries and rings the doorbell once. It also prints the
utilisation of the read port, the scale lanes, the square-root unit, the
dot-array issue and the R and W channels over the batch, the peak number of
outstanding writes, the data writes per matrix and the cycles of the first and
last slot start.

``test_random_accuracy`` runs 1,000 conditioned matrices of uniformly drawn
order 1 to 16 through client 0 with a ring of 64 entries. When ``HEAD``
passes a record, L is read back and compared with
``numpy.linalg.cholesky(A / 2^AFRAC) * 2^LFRAC`` of the same INT16 input,
with ``LFRAC`` from the record. A matrix misses when any element of the lower
triangle differs by more than 2 LSB. Every miss is printed with its order,
``AFRAC``, condition number and worst element, and the median and largest
condition number of the set are printed with the result.

``test_write_stalls_full_load`` loads all four clients (weights 3, 1, 2 and 1,
rings of 16) with 30 jobs each of order 1 to 16. On top of the standard
backpressure, ``wready`` is held low for runs of 60 to 400 cycles between
open runs of 10 to 120 cycles, so the write path fills and the sequencer has
to hold its issues. Every result must be bit-exact. The run counts only when
issues paused for at least 100 cycles at least once, which shows that the
stall reached the issue path.

``test_weighted_issue_share`` loads four clients with weights 4, 2, 1 and 1,
rings of 64 entries and orders 4 to 16. After 1,500 cycles of warm-up, the
issues of each client are counted over a window of 20,000 cycles. The ratio
of client c is ``(issues_c / issues) / (weight_c / 8)``. The lowest ring fill
seen by the feeder in the window is printed with it.

``test_idle_client_latency`` uses client 3 (weight 1) as the idle client and
one order-16 matrix with ``AFRAC`` 0. The job is first timed with the engine
otherwise idle, which gives the reference. Clients 0 to 2 (weights 4, 2 and 1,
rings of 64, orders 4 to 16) are then loaded. After 1,500 cycles the job is
injected at ten phases. Phase k (0 to 9) waits for the next record of
client 0 and then for 23 times k cycles before the doorbell, and each
injection waits for the previous one to retire. The load is then drained and each loaded ring is
refilled with an order-16 job followed by order-1 jobs, which the feeder keeps
topping up. The job is injected once more as soon as the order-16 job of
every loaded client has entered a slot, while the order-1 jobs wait behind
it. The worst of the ten phases and this case must each stay within 1.5 times
the reference.

Four-client tests
-----------------

The tests in ``dv/tests/test_kc_clients.py`` run all four clients at once and
cover isolation, the error and halt paths, disable and drain, write ordering,
reset under load, job tags and the per-client access rules. They run with
``make test-clients`` in ``build/clients/`` in about nine minutes.

Layout
~~~~~~

Each client owns one quarter of the test memory as its window (64 KiB from
``0x4000_0000 + 0x1_0000 * c``). Its ring is placed at the base of the window
and its 60 job slots of 1 KiB follow from offset 0x1000, so no two clients
share a byte. The slots of a client are reused in turn once 60 jobs have been
posted.

After the clients are configured, most tests restrict the bus further. Every
read must then lie inside a ring or inside the A range of a posted job, and
every data write inside the L range of a posted job.

Environment additions
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Function
   * - Read error rules
     - A read burst that overlaps a given range is answered with SLVERR or
       DECERR, on every beat or only on the beats inside the range. The start
       address of every failed burst is kept.
   * - Write error rules
     - A write to a given range, optionally on one ``AWID`` only, is answered
       with SLVERR or DECERR. The data is still stored, so an L or record
       write that fails is expected in memory.
   * - Read delays
     - Reads that start inside a given range are answered a fixed number of
       cycles late.
   * - Write-response jitter
     - Each write response is delayed by a random 0 to N cycles. Responses of
       one ID keep their order.
   * - Bus trace
     - The monitor can log every AR, R-last, AW and B handshake with its cycle,
       ID and address. The drain time, tag occupancy and safety-client latency
       are computed from it.
   * - Record count
     - Every record write is counted per ring entry. At the end of a test each
       entry must have exactly as many record writes as records retired.
   * - Register model
     - A halt event sets ``HALTED``, ``HALT_CAUSE``, ``FAIL_INDEX`` and
       ``IRQ_STATUS.ERROR`` and clears ``ENABLE``. A later halt keeps the first
       cause and index. An accepted enable clears ``HALTED`` and
       ``HALT_CAUSE``.

Note that the memory wakes up for every new request, because a request can
fall due before those already queued once delays or jitter are in use.

Every test ends by reading ``HEAD`` of each client, comparing every register
and ``irq_o`` with the model, checking the record counts and comparing the
whole memory with the expected image. Each test body runs under a cycle
watchdog as well as the simulation-time limit of its decorator.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Stimulus and checks
   * - ``test_four_clients``
     - 101
     - Weights 4, 2, 1 and 1 and ``EPSILON`` 0, 0x40, 0x180 and 0x10. Client
       0 first runs 16 order-16 jobs, then clients 1 to 3 run 12 jobs each of
       order 1 to 8 in the slots just freed. Finally all four run 20 jobs of
       order 1 to 16 together, and each ring also receives three order-16
       matrices that sit at the pivot threshold of client 2, so the same data
       ends differently on different clients.
   * - ``test_read_error``
     - 102
     - Four clients with 16 jobs each. On client 1, an order-16 job gets
       SLVERR on the third beat of A only, and an order-12 job gets DECERR on
       every beat of A. Exactly those two records must read ``READ_ERR``, and
       no write may touch their L ranges.
   * - ``test_write_error``
     - 103
     - Four clients with 16 jobs each. An order-16 job of client 0 gets
       DECERR on its second reciprocal beat, and an order-9 job of client 3
       gets SLVERR on its first L beat. Exactly those two records must read
       ``WRITE_ERR``, with L and the reciprocals written in full.
   * - ``test_descriptor_error``
     - 104
     - Client 1 posts 24 jobs in a ring of 32, and the descriptor read that
       covers entry 12 fails with SLVERR. The client must halt with cause 1,
       ``FAIL_INDEX`` at the first entry of that read and ``irq_o[1]`` high.
       It must drain with ``HEAD`` at or before that entry, and every entry
       from ``HEAD`` on must be untouched. After the enable it must finish the
       ring and a clean batch of 14 jobs that wraps it. Clients 0, 2 and 3 run
       36 jobs each throughout.
   * - ``test_record_error``
     - 105
     - Client 2 posts 44 jobs in a ring of 64. The record of entry 6 fails
       with SLVERR and that of entry 9 with DECERR. The client must halt with
       cause 2 and ``FAIL_INDEX`` 6, ``HEAD`` must pass every dispatched job,
       entry 9 must fail only if it was dispatched, and the undispatched
       entries must be untouched. After the enable, no ring entry below
       ``HEAD`` may be read again, and the rest of the ring and a clean batch
       of 16 jobs must complete.
   * - ``test_drain_time``
     - 106
     - Clients 0 to 2 each run 44 order-16 jobs. Client 3 posts 28 jobs of
       order 8 to 16 and is disabled after four records, with only
       ``IRQ_ENABLE.DRAINED`` set. The drain time is measured as described
       below and must not exceed the specification's limit of 16,384 / D
       cycles with D dot units (2,048 cycles with eight). The untouched
       entries are then run after a new enable.
   * - ``test_drain_time_solve``
     - 112
     - As ``test_drain_time``, but every job of all four clients is an
       order-16 solve with four right-hand sides, placed in the last 128
       bytes of its job slot. Clients 0 to 2 post 28 each and client 3
       posts 20. Each of clients 0 to 2 must still have at least eight
       records to write when client 3 drains, so the block was loaded for the
       whole drain.
   * - ``test_disable_with_fetch_waiting``
     - 114
     - Rings of 64 entries at weight 1. Clients 1 to 3 keep 16 order-16 jobs
       queued each, and their reads are answered after 250 cycles, those of
       client 0 after 3. The memory drives each write response in the cycle
       after its write. Once client 0 has run one job in entry 0, reads of
       clients 1 to 3 issued up to the stop are answered 400 cycles later
       still, so every read ID is in use from the ``TAIL`` write to the stop
       edge, which the test requires. Entries 1 to 10 are then posted with
       ``TAIL`` 11, and ``CTRL`` is written to 0 starting 0, 1, 2, 3, 5, 8,
       12, 16 or 24 cycles after the ``TAIL`` write completes, one run for
       each. The stop edge is the edge that completes the ``CTRL`` write. No
       descriptor read of client 0 may have ``ARVALID`` sampled high for the
       first time later than one edge after the stop edge. ``STATUS`` must read
       ``ENABLED`` 0, and ``irq_o[0]``, which carries ``DRAINED`` alone, must
       rise within 8 cycles of the stop edge or of the last response to a
       request of client 0, whichever is later. Only entries whose descriptor
       read ended before the stop edge may run. After the next enable the
       first descriptor read must start at ``HEAD``, and every entry must
       complete once.
   * - ``test_halt_with_fetch_waiting``
     - 115
     - As ``test_disable_with_fetch_waiting``, but the record of entry 0 is
       answered with SLVERR, and its response is held so that the B
       handshake comes 0, 1, 2, 3, 5, 8, 12, 16 or 23 cycles after the
       ``TAIL`` write completes. The stop edge is the edge after that
       handshake, from which the client is halted with cause 2 and
       ``FAIL_INDEX`` 0, and ``STATUS`` must read 0x24 until it drains. With
       0 cycles, the halt takes effect on the first edge at which the block
       can use the new ``TAIL``.
   * - ``test_weight_change``
     - 107
     - Four clients with 28 jobs each. Every 300 cycles all four weights are
       rewritten (four sets, among them 1 and 15), together with a write
       without privilege and a write of 0, which must both be refused.
   * - ``test_response_order``
     - 108
     - Rings of 16, 24, 32 and 12 entries with 30 jobs each, write-response
       jitter of 200 cycles and ``HEAD`` polled every 4 cycles. Records must
       be issued in ring order, and ``HEAD`` must never pass a record whose
       response has not been seen. More than half as many responses as there
       are records must overtake an older write of another ID. The stall
       budget is 8,000 cycles, because the jitter slows the data writes.
   * - ``test_reset_busy``
     - 109
     - Four clients with 20 jobs each are reset after three records of client
       0. A privileged ``WIN_BASE`` write of client 2 starts in the first
       cycle after ``rst_ni`` rises and must take effect. The outputs must
       stay low for two edges, every register must read its reset value, and
       memory may change only in the rings and in the L ranges of unfinished
       jobs. A clean batch of 16 jobs per client follows.
   * - ``test_job_tags``
     - 110
     - Client 3 (weight 1) first runs one order-16 job alone. Clients 0 and 1
       (weight 4, rings of 64) then each post an order-16 job, whose A reads
       are delayed by 3,000 cycles, followed by 56 order-1 jobs. After 1,000
       cycles client 3 posts the same kind of job again. Its record must
       return before the first record of clients 0 and 1. A job counts as
       holding a tag from its first A read to its record write. No client may
       hold more than 40, clients 0 and 1 together may hold at most 44 while
       clients 2 and 3 hold none, and together they must reach at least 40,
       so the backlog really held the tags.
   * - ``test_tag_limit``
     - 113
     - Client 0 (ring of 64) posts an order-16 job whose A reads are delayed
       by 3,000 cycles, followed by 56 order-1 jobs. Half-way through the
       delay client 1 posts an order-8 job, whose record must return. Shortly
       before the delayed data arrives, client 0 must have written no record
       and must have read A of exactly 40 jobs. The limit of 40 is the one
       that binds, because the reserve of the three other clients, which
       hold no tag, still leaves 42.
   * - ``test_register_access``
     - 111
     - For each client in turn, an order-16 job with a delayed A read and two
       small jobs keep the client busy. While it is enabled and again after
       ``ENABLE`` is cleared but before it drains, writes of ``RING_BASE``,
       ``RING_SIZE``, ``WIN_BASE`` and ``WIN_LIMIT``, with and without
       privilege, a second enable and ``TAIL`` at ``RING_SIZE`` are refused,
       while ``TAIL`` within the ring and a privileged ``WEIGHT`` are
       accepted. Once drained, window writes need privilege, an enable with
       the ring outside the window is refused, and a new ring of 8 entries
       with a lowered window runs ten jobs.

Measured figures
~~~~~~~~~~~~~~~~

The drain time runs from the completion of the disable write to the rising
edge of ``irq_o[3]``. The memory time is the number of cycles in that
interval during which at least one request of client 3 was waiting for the
memory, from its AR or AW handshake to its last R beat or its B handshake.
Requests of client 3 are its records and every read or data write inside its
window. The net drain time is the drain time less the memory time.

The safety-client latency is measured from the completion of the ``TAIL``
write, to the first A read of the job (dispatch) and to the B handshake of
its record.

.. list-table::
   :header-rows: 1

   * - Figure
     - Seen
     - Limit
   * - Drain time, total
     - 852 cycles
     - none
   * - Drain time, net of memory time
     - 3 cycles
     - 2,048 cycles
   * - Drain time with order-16 solves, total
     - 1,358 cycles
     - none
   * - Drain time with order-16 solves, net of memory time
     - 263 cycles
     - 2,048 cycles
   * - Safety job, dispatch, idle and behind the backlog
     - 117 and 117 cycles
     - none
   * - Safety job, record, idle and behind the backlog
     - 793 and 798 cycles
     - before the backlog's first record
   * - Tags held by clients 0 and 1 at the safety doorbell
     - 16 and 28
     - 44 together

The client under drain always has a request at the memory, so the memory time
covers almost the whole drain. The total alone is already below the limit. With
solves the memory time covers less of the drain, because the 2n solve steps
of a job run in its slot without any request at the memory.

Soak
----

``dv/tests/test_kc_soak.py`` holds one test, ``test_soak``, which runs
constrained-random traffic on all four clients at once. The seed is taken
from ``KC_SOAK_SEED`` and the number of planned jobs per client from
``KC_SOAK_JOBS``. Without them the test runs seed 1 with 20 jobs per client,
which keeps ``make coverage`` short. Job and descriptor generators are in
``dv/tests/kc_soak_stimulus.py``.

Each client owns the lower 62 KiB of its quarter of the test memory as its
window. Its ring sits at the base, 56 job slots of 1 KiB follow (A at offset
0, L at 0x200, right-hand sides from 0x380), and the top 2 KiB of the window
is a scratch area that only invalid descriptors point into. The rest of the
quarter lies outside every window.

Every seed contains each of the following at least once, on clients drawn
at random. The other jobs and episodes are drawn with fixed weights.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Content
   * - Clients
     - Four rings of 5 to 32 entries, weights 1 to 15, ``EPSILON`` from 0 to
       4,096 in steps of 256 and a random ``IRQ_ENABLE``. Rings wrap many
       times and some are resized.
   * - Jobs
     - Factor and factor-and-solve (1 to 4 right-hand sides, random
       ``BFRAC``), orders 1 to 16, random even ``AFRAC``, random values in the
       ignored fields, good and conditioned matrices, matrices that fail at a
       random column or only at their last one.
   * - Pivots at the threshold
     - A column cut off from the rest of the matrix with diagonal
       ``EPSILON / 256``, so its pivot equals the threshold and the job ends
       ``NOT_PD``, or with diagonal one LSB higher, so it passes. Coupled
       columns are also lowered to within one LSB below or above the
       threshold.
   * - Data errors
     - SLVERR and DECERR on one beat of A or of b, which must give
       ``READ_ERR``, and on one L line, reciprocal beat or solution beat, which
       must give ``WRITE_ERR``.
   * - Descriptor errors
     - ``BAD_DESC`` of every kind and ``WINDOW_ERR`` with ranges above the
       limit, below the base and wrapping past 2^32.
   * - Halts
     - SLVERR and DECERR on a descriptor read (cause 1) and on a record
       (cause 2), sometimes with a second record error while halted.
   * - Disable
     - ``ENABLE`` cleared less than 800 cycles after a doorbell with jobs in
       flight.
       ``HEAD`` must not move once the client is drained.
   * - Register changes
     - ``EPSILON`` rewritten while jobs run, only when no pending job ends
       differently under the new value, and ``WEIGHT`` rewritten every 100 to
       800 cycles, with refused writes among them.
   * - Memory
     - Backpressure of 0 to 50 % on each channel, write-response jitter below
       120 cycles, and extra latency below 400 cycles on random A reads and
       below 150 cycles on each ring.

After a halt or a disable the test follows the recovery of the interface
specification. It waits for ``DRAINED``, checks that every entry from
``HEAD`` on is untouched, compares the client's registers with the model and
clears ``IRQ_STATUS``. It may then change ``EPSILON`` and may reconfigure the
ring, in which case an enable with the ring outside a lowered window must be
refused, the pending entries are dropped and posted again on the new ring.
Finally it sets ``ENABLE``.

The soak adds the following checks to those of every test.

* A descriptor read covers only ring entries that hold a posted descriptor
  whose record has not been issued. Every other read lies inside the A or b
  range of a live job, inside its own client's window, and every data write
  inside the L or b range of a live job. A job is live from its post to the
  address handshake of its record.
* Every data write beat carries exactly the model's strobes and bytes and is
  written once. A record is issued only after every beat of its job.
* Each ring entry receives exactly one record per retired job, in ring
  order, and dropped entries none. ``HEAD`` stops before the failed
  descriptor read and passes the failed record. ``FAIL_INDEX`` holds the
  first entry of the failed read or the entry of the first failed record.
* At the end every register, ``irq_o`` and the whole memory are compared with
  the model, and every injected error must have been answered exactly once.

Running the soak
~~~~~~~~~~~~~~~~

``make soak SEEDS=N`` runs seeds 1 to N, ``SEEDS="3 7 11"`` runs a list and
``SEED=K`` runs seed K alone. ``SOAK_JOBS`` sets the planned jobs per client
(60) and ``SOAK_PARALLEL`` the seeds run at once (3). Under ``make -j`` the
seeds share the job slots of that make instead. Each seed runs in
``build/soak/seed_<N>/`` under a watchdog of 40,000 plus 2,500 times
``SOAK_JOBS`` cycles, and a seed still running at the limit is reported as a
hang. ``KC_SOAK_CYCLES`` in ``EXTRA_ENV`` sets another limit, and a run that
stops advancing simulated time is ended after ``SOAK_WALL`` seconds (1,800).
One line is printed per seed with the seed, the retired and dropped
jobs, the clients, the errors injected, the outcome and the cycles, and one
line sums the jobs, errors and cycles over the seeds.

A seed passes only when its test passed in ``results.xml``, the simulator
exited with status 0, the log holds no failed assertion and the test printed
its summary line. The target fails when any seed fails. A failing seed stays
in the runs and is listed in ``dv/known_failures.txt`` as ``soak_seed_<N>``
with its reason. It is then reported as a known failure and does not fail the
target. ``make soak-selfcheck`` runs one seed on a copy of the testbench with
an added assertion that fires at every record write. It passes only when the
seed fails on the assertion alone while its cocotb test passes.

``make soak-ci``, part of ``make test``, runs seeds 1 to 4 with the default
size in about one minute.

Corner cases and invariants
---------------------------

.. list-table::
   :header-rows: 1

   * - Corner case or invariant
     - Covered by
   * - A matrix that loses definiteness only at its last column inside a
       batch of good matrices
     - ``test_kc_chol.test_failures``, ``test_kc_solve.test_solve_failures``,
       ``test_kc_soak.test_soak``
   * - Order-1 matrices and diagonals at both ends of the INT16 range
     - ``test_kc_chol.test_order_one``, ``test_kc_chol.test_diagonal_extremes``
   * - A read error for one client mid-batch while the others run
     - ``test_kc_clients.test_read_error``, ``test_kc_soak.test_soak``
   * - A weight change or a client disable with jobs in flight
     - ``test_kc_clients.test_weight_change``,
       ``test_kc_clients.test_drain_time``,
       ``test_kc_chol.test_disable_in_traffic``, ``test_kc_soak.test_soak``
   * - A slot reused in the cycle after its completion
     - Every top-level module that queues matrices behind busy slots, most
       often ``test_kc_fairness``, ``test_kc_clients`` and ``test_kc_latency``.
       The cover point ``sched_slot_reuse_next_cycle_c`` must be hit in
       ``make coverage``.
   * - A descriptor dispatched in the cycle of the disable write
     - ``test_kc_chol.test_disable_at_dispatch``
   * - A client that holds its 40 job tags while its records wait for the
       first job
     - ``test_kc_clients.test_tag_limit``
   * - Exactly one record per accepted descriptor, in ring order per client
     - The ring-order and ``HEAD`` checks of every test, the record counts of
       ``test_kc_clients`` (``test_descriptor_error`` and
       ``test_record_error`` for halts), ``test_kc_soak.test_soak``
   * - Nothing read or written outside the owner's window, and nothing a
       client reads or receives written by another client's job
     - ``test_kc_clients.test_four_clients``,
       ``test_kc_chol.test_bad_descriptors``, ``test_kc_soak.test_soak``
   * - No dot product issued before the columns it reads are written
     - The concurrent assertions of the RTL, in every simulation. A failed
       assertion fails the run, as described under checks.
   * - Every result bit-exact against the model
     - Every top-level test, ``test_kc_soak.test_soak`` with every seed

Reduced dot-unit counts
-----------------------

The top parameter ``NumDotUnits`` builds the block with 8, 4, 2 or 1 dot
units. With fewer units a column is issued in several passes, and every
result must be bit-identical to that of eight units: L, the reciprocals, the
solutions, ``SAT``, the status and ``FAIL_COL``. Only the time changes. The
top-level suites therefore run unchanged at a reduced count, against the same
model and the same expected values.

.. list-table::
   :header-rows: 1

   * - Make target
     - Test module
     - Build folder
   * - ``test-top-dN``
     - ``test_kc_chol``
     - ``build/top_dN``
   * - ``test-clients-dN``
     - ``test_kc_clients``
     - ``build/clients_dN``
   * - ``test-solve-dN``
     - ``test_kc_solve``
     - ``build/solve_dN``
   * - ``perf-batch-dN``
     - ``test_kc_perf``
     - ``build/perf_dN``
   * - ``latency-dN``
     - ``test_kc_latency``
     - ``build/latency_dN``

N is 1, 2 or 4. The target sets the top parameter of the simulator and
exports ``KC_DOT_UNITS`` with the same count to the tests, which assume 8
when it is not set. The register model expects the count in bits 15:8 of
``CONFIG``, and every test of these modules reads ``CONFIG`` at its end and
fails when the field differs from ``KC_DOT_UNITS``.

A column takes up to 8/N passes, so every simulation-time limit, ``HEAD``
stall budget, drain and feeder budget and test watchdog is multiplied by
8/N. At eight units they keep the values given above. The drain limit is
the specification's own, 16,384 / N cycles.

``make test`` runs ``test-top-d2``, ``test-clients-d2``, ``test-solve-d2``,
``test-top-d4`` and ``test-top-d1``. ``make perf-batch`` and ``make latency``
also run ``perf-batch-d2`` and ``latency-d2``. These print their ``FIGURE``
lines with the count in the name and check no throughput or latency target,
because the targets belong to the eight-unit block. Every other check of
those tests applies at every count.

The figures below were printed by these targets at the current RTL, with the
eight-unit values from the targets of the full block.

.. list-table::
   :header-rows: 1

   * - Figure
     - 8 units
     - 4 units
     - 2 units
     - 1 unit
   * - Dot-array issues per order-16 matrix
     - 15
     - 27
     - 51
     - 99
   * - Batch of 64 order-16 matrices, doorbell to last record
     - 1,777 cycles
     - 2,331 cycles
     - 3,824 cycles
     - 6,863 cycles
   * - Batch rate of order-16 solves with four right-hand sides, per 1,000
       cycles
     - 14.96
     - 12.82
     - 7.64
     - 4.13
   * - Worst loaded latency of the idle client, times its idle latency
     - 1.06
     - 1.14
     - 1.69
     - 2.75
   * - Drain with factor jobs, net of memory time
     - 3 cycles
     - 10 cycles
     - 12 cycles
     - 295 cycles
   * - Drain with order-16 solves, net of memory time
     - 263 cycles
     - 217 cycles
     - 864 cycles
     - 3,048 cycles
   * - Drain limit of the specification
     - 2,048 cycles
     - 4,096 cycles
     - 8,192 cycles
     - 16,384 cycles

``test-top-d1`` takes about 30 seconds on the simulator, about as long as
``test-top``.

Gate-level run
--------------

``make gls`` runs the routed netlist of the release layout (four dot units)
in four states from unknown values, with the platform's cell models and no
timing. The testbench top ``dv/tb/kc_chol_tb.sv`` instantiates the netlist
without parameters when ``KC_NETLIST`` is defined, and ``dv/gls/fakeram7_64x256.sv`` models the
landing-buffer macro, with unknown read data in a write cycle. The run takes
``test_reset_known`` from ``dv/gls/test_kc_gls.py``, which requires every AXI
valid and ready output, ``pready_o`` and ``irq_o`` to be known in each of the
64 cycles after reset is released, and three tests of the RTL suites:
``test_kc_chol.test_every_order``, ``test_kc_chol.test_failures`` (with a
matrix that fails at its last column) and ``test_kc_clients.test_read_error``,
against the same model with ``KC_DOT_UNITS`` set to 4. ``make gls-rtl`` runs
the same selection on the RTL.
