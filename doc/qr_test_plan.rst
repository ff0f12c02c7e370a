QR engine test plan
===================

The QR engine is verified against one transaction-level model,
``dv/model/kc_qr_model.py``, written from the Kaposvar-CHOL QR engine
interface specification. The model follows every rounding and saturation
point of the specification with Python integers and returns, for each job,
the bytes that must appear in memory and the record. The top-level tests run
the whole block under cocotb 2.1 on the simulator, with a memory model of a
fixed 100-cycle latency, random backpressure on every channel and read data
returned out of order and interleaved between IDs. Every byte of memory is
compared with the model after every test, so a test also fails when
anything outside a job's outputs changes. Records are checked in ring order
per client, exactly one per accepted job, each issued only after the
responses of its data writes.

The hardest units also have testbenches of their own, each checked against
an independent model of the specification's rules, and every unit carries
concurrent assertions on its handshakes, ports and invariants, which are on
in every simulation.

Model
-----

``make check-qr-model`` compares the model with float64 before any test
uses it: the square root and its Newton step over every mantissa range,
1,500 random problems against ``numpy.linalg.qr`` and ``numpy.linalg.lstsq``
(R, z and the residual norm within 2 LSB, x within its bound), the exact
values of QR-01 and QR-05, and the rank and descriptor rules.

Top-level suites
----------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Module
     - Tests
   * - ``test-qr``
     - ``test_kc_qr.py``
     - ``test_qr_id_and_config``, ``test_qr_register_access``,
       ``test_qr_sizes``, ``test_qr_special_inputs``,
       ``test_qr_rank_deficiency``, ``test_qr_saturation``,
       ``test_qr01_small_elements``, ``test_qr05_column_near_limit``,
       ``test_qr_reset_in_traffic``
   * - ``test-qr-clients``
     - ``test_kc_qr_clients.py``
     - ``test_qr02_idle_client``, ``test_qr03_slot_rebind``,
       ``test_qr04_full_load_zero_rows``, ``test_qr_read_errors``,
       ``test_qr_write_errors``, ``test_qr_bad_descriptors``,
       ``test_qr_disable_and_drain``, ``test_qr_halts``,
       ``test_qr_random_mix``
   * - ``test-qr-traffic``
     - ``test_kc_qr_traffic.py``
     - ``test_qr_traffic_mixed``, ``test_qr_traffic_weight_change``,
       ``test_qr_traffic_disable_drain``, ``test_qr_traffic_read_error``,
       ``test_qr_traffic_halts``, ``test_qr_traffic_slot_reuse``

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Unit
     - Checked against
   * - ``test-qr-gen``
     - ``kc_qr_gen``
     - the specification's integer formulas bit for bit, and c, s, y and the
       residual root against float64 within bounds derived in the testbench,
       over every normalization case
   * - ``test-qr-rot``
     - ``kc_qr_rot``
     - an integer model of moves, zero rows, loads, rotations and writeback
       beats at every output and offset
   * - ``test-qr-dma``
     - ``kc_qr_dma``
     - a memory that reorders, interleaves, stalls and returns errors, and a
       model of the scan, landing, streaming, writes and records
   * - ``test-qr-rstore``
     - ``kc_qr_rstore``
     - a model of the R store, the rank answers and the exponent choice
   * - ``test-qr-back``
     - ``kc_qr_back``
     - a model of back substitution and the x beat
   * - ``test-qr-sched``
     - ``kc_qr_sched``
     - a model of the tag, slot, served-first and kept-slot rules and the
       records
   * - ``test-qr-seq``
     - ``kc_qr_seq``
     - a row-by-row model of the rotations with every neighbour unit at its
       fixed offset

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Every n from 1 to 8 with m < n, m = n, 8, 9, 16, 17, 63 and 64,
       opcode 0 and 1
     - ``test_qr_sizes``
   * - Zero elements, sparse rows, all-zero rows, a zero column, INT16
       extremes at both ends, single-digit and full-scale inputs
     - ``test_qr_special_inputs``, ``test_qr04_full_load_zero_rows``
   * - Rank deficiency at every column, the last among them, inside a batch
       of good problems, and the epsilon boundary
     - ``test_qr_rank_deficiency``
   * - QR-01 (small elements) and QR-05 (a column that rounds to 32,768)
     - ``test_qr01_small_elements``, ``test_qr05_column_near_limit``
   * - QR-02, an idle client's job while three clients saturate
     - ``test_qr02_idle_client``
   * - QR-03, an m < n problem and a zero column in a slot just released by
       another client's job
     - ``test_qr03_slot_rebind``, ``test_qr_traffic_slot_reuse``
   * - A slot bound in the cycle after its release, including an m < n
       problem of another client
     - ``test_qr_traffic_slot_reuse``, which counts these cases
   * - A read error in the first read and in the second read of a row, after
       rotation has started, while other slots run
     - ``test_qr_read_errors``, ``test_qr_traffic_read_error``
   * - Write errors on R and on x
     - ``test_qr_write_errors``
   * - Every bad-descriptor rule and every window range
     - ``test_qr_bad_descriptors``
   * - A weight change with jobs in flight
     - ``test_qr_traffic_weight_change``
   * - A client disable with jobs in flight, drain measured against the
       specification's bound
     - ``test_qr_traffic_disable_drain``, ``test_qr_disable_and_drain``
   * - Each halt cause and its recovery
     - ``test_qr_halts``, ``test_qr_traffic_halts``
   * - Reset in mid-traffic and an APB access in the first cycle after reset
     - ``test_qr_reset_in_traffic``
   * - Saturation of x
     - ``test_qr_saturation``

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - Every accepted problem gets exactly one record, in ring order per
       client
     - the environment, in every top-level test
   * - No rotation issues before the R row it reads is written
     - ``board_issue_not_busy_a`` and ``board_wb_busy_a`` in the sequencer,
       the rotation array's assertions on its context and R-row writes, and
       the scoreboard proof
   * - Rows reach every R row in row order
     - ``board_rrow_order_a`` and ``board_row_order_a`` in the sequencer,
       and the scoreboard proof
   * - Every step of a row is made, on its next nonzero element, every busy
       flag is released once, and all-zero rows are skipped
     - the scoreboard proof
   * - An R row, diagonal copy, residual sum or reciprocal that is read
       holds the last value written before the read
     - ``rstore_read_loaded_row_a`` in the R store, and the R store's rows
       proof
   * - The R RAM never reads and writes one word in the same cycle
     - ``rstore_read_not_written_a`` and ``ram_same_word_a``, and the R
       store's rows proof
   * - The output shift, ``FX`` and returned residual use only the rows the
       job wrote below n
     - ``test-qr-rstore`` and the R store's exponent proof
   * - Every back-substitution step is done exactly once and reads the x of
       the earlier steps of its job
     - ``back_step_order_a`` and ``back_step_one_at_a_time_a`` in the
       back-substitution unit, and its proof
   * - Nothing a client reads or receives was written by another client's
       job
     - the memory comparison of every top-level test,
       ``test_qr03_slot_rebind`` and ``test_qr_traffic_slot_reuse``
   * - No AXI address leaves the owner's window
     - ``ar_window_a`` and ``aw_window_a`` in the DMA, and the bus monitor
       of the environment
   * - One write per cycle on every context, R-row, residual and landing port
     - the assertions of ``kc_qr_rot``, ``kc_qr_rstore`` and
       ``kc_qr_dma_land``

Formal proofs
-------------

``make formal`` proves the scoreboard ``kc_qr_seq_board``, the RAM wrapper
``kc_ram_1r1w``, the R store ``kc_qr_rstore`` and the back-substitution unit
``kc_qr_back`` without a bound, by induction. Each proof plays the unit's
neighbours at their fixed offsets and checks the unit against its own record
of what was issued and written. The properties, the environment of each
proof and its limits are given in the document "Formal proofs", section
"QR engine".
