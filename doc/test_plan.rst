Kaposvar-CHOL top-level test plan
=================================

The top-level tests drive ``kc_chol`` through its APB and AXI ports only and
compare everything the block writes with a transaction-level reference model.
The model and the expected values are derived from ``doc/interface.rst`` alone.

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
       different IDs overtake each other. Each ID stays in order.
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
* Valid and payload are held on AW and AR until ready.
* While ``rst_ni`` is low, ``pready_o``, the AXI valid and ready outputs and
  ``irq_o`` are low.
* No AXI request touches the A or L range of a descriptor that must end with
  ``BAD_DESC`` or ``WINDOW_ERR``.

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

Solve tests
-----------

``dv/tests/test_kc_solve.py`` runs the factor-and-solve opcode through the
same environment. The model solves with the integer arithmetic of the solve
section of ``doc/interface.rst``, so every solution, L row, reciprocal and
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
READ_ERR, WRITE_ERR, halts and several clients are not covered by these
tests. ``make test-solve`` runs the solve tests into ``build/solve``.
