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
       ``test_qr_reset_in_traffic``, ``test_qr_back_substitution_clip``,
       ``test_qr_rows_change_in_flight``
   * - ``test-qr-clients``
     - ``test_kc_qr_clients.py``
     - ``test_qr02_idle_client``, ``test_qr03_slot_rebind``,
       ``test_qr04_full_load_zero_rows``, ``test_qr_read_errors``,
       ``test_qr_write_errors``, ``test_qr_bad_descriptors``,
       ``test_qr_disable_and_drain``, ``test_qr_halts``,
       ``test_qr_random_mix``, ``test_qr_read_error_timing``,
       ``test_qr_disable_with_fetch_waiting``,
       ``test_qr_halt_with_fetch_waiting``
   * - ``test-qr-traffic``
     - ``test_kc_qr_traffic.py``
     - ``test_qr_traffic_mixed``, ``test_qr_traffic_weight_change``,
       ``test_qr_traffic_disable_drain``, ``test_qr_traffic_read_error``,
       ``test_qr_traffic_halts``, ``test_qr_traffic_slot_reuse``,
       ``test_qr_traffic_write_stall``, ``test_qr_traffic_tag_limit``,
       ``test_qr_traffic_record_limit``, ``test_qr_traffic_fast_responses``,
       ``test_qr_traffic_next_cycle_responses``,
       ``test_qr_traffic_disable_at_dispatch``, ``test_qr_traffic_landing_skid``,
       ``test_qr_traffic_held_client``

Soak
----

``test_kc_qr_soak.test_qr_soak`` runs constrained-random traffic on all four
clients at once, with the episodes, plans and end checks it shares with the
soak of the Cholesky engine. The seed is taken from ``KC_SOAK_SEED`` and the
number of planned jobs per client from ``KC_SOAK_JOBS``.

Each client owns its quarter of the test memory as its window. Its ring of 4
to 32 entries sits at the base, and the rows and outputs of its jobs are
placed in the rest of the window, which is reused as jobs retire. One client
of every ring configuration has 4 entries, so that some ring wraps between
resets. Each seed draws backpressure of up to 50% on every AXI channel, a
read latency of 100 to 399 cycles for every 2 KiB of memory and write
responses that are reordered across IDs by up to 120 cycles. ``EPSILON`` of
each client is drawn from 0, 1, 4, 16, 100 and 1,000.

.. list-table::
   :header-rows: 1

   * - Job
     - Drawn as
   * - Good problem
     - m from 1 to 64 and n from 1 to 8, opcode 0 or 1, elements of a random
       scale from single digits to full range
   * - Short problem
     - m < n, which ends ``RANK_DEF``
   * - Special inputs
     - sparse rows, a zero column, INT16 extremes, single digits or an
       all-zero A
   * - Read error
     - SLVERR or DECERR on one row, in its first read or, for m of 17 or
       more, in the second read of a row from the seventeenth on
   * - Write error
     - SLVERR or DECERR on one R row, or on x of a problem that ends ``DONE``
       with opcode 1
   * - Bad descriptor
     - each rule of the interface specification, section "Descriptor"
   * - Window error
     - rows, R or x that run past the limit, start below the base, lie in
       another client's window or at the top of the address space

Every seed carries at least two short problems, one of special inputs,
each of the eight read and write errors (two kinds, two responses) and one
bad and one window descriptor. Ignored descriptor bits carry random values in
30% of the descriptors. The clients run their episodes in parallel:

* a batch of up to 12 jobs with random doorbells, then a wait for part of
  them,
* a disable with jobs in flight, the drain, a check that ``HEAD`` stays and
  the pending entries are untouched, the registers against the model, and the
  enable,
* a descriptor read error on one entry of a batch, or a record write error
  (sometimes with a second one on a later record), the halt, the drain, the
  registers against the model and the recovery.

Every seed runs both halts with both responses and two disables. Meanwhile
``WEIGHT`` of a random client is written every 100 to 800 cycles, and some
of those writes are refused. The
episodes are split into two or three rounds with a reset between them. Before
the reset every client posts a batch and one ``WEIGHT`` is written, and
``rst_ni`` falls 50 to 3,500 cycles later with the jobs in flight. The checks
of ``test_qr_reset_in_traffic`` follow. The rings are then configured afresh
and the dropped jobs are posted again.

Every record is compared with the model byte for byte, which covers the
status, ``SAT``, ``FAIL_COL``, both exponents, the residual, the user tag,
the phase and the zero words, in ring order per client and only after the
responses of its data writes. Every R and x beat is written exactly once with
the model's strobes and zero outside them, and every row is read once or
twice as specified. At the end every register, ``irq_o`` and the whole memory
are compared with the model, every injected error must have been answered
exactly once, and the seed must have delivered every kind of stimulus above,
every status and a ring wrap. A client whose ``HEAD`` stays for 20,000 cycles
fails the seed, and a watchdog fails it as a hang when no record retires and
no episode or reset starts for 100,000 cycles (``KC_SOAK_IDLE_CYCLES``).

``make soak-qr`` takes ``SEEDS``, ``SEED``, ``SOAK_PARALLEL`` and
``SOAK_WALL`` as ``make soak`` does, and ``SOAK_QR_JOBS`` sets the planned
jobs per client (16). Each seed runs in ``build/soak_qr/seed_<N>/``. One line
is printed per seed with the jobs posted, the records, the dropped jobs, the
errors of each kind, the disables, the resets, the accepted ``WEIGHT`` writes
and the cycles, and one line sums them over the seeds. A seed passes under
the rules of the Cholesky soak (Kaposvar-CHOL top-level test plan, section
"Running the soak"), so a failed assertion fails it although its cocotb test
passes, and ``make soak-qr-selfcheck`` shows this on a copy of the testbench.
A failing seed is listed in ``dv/known_failures.txt`` as
``soak_qr_seed_<N>``. ``make soak-qr-ci``, part of ``make test``, runs seeds
1 to 4.

Every run of the following table passed on the current RTL, with no failed
assertion. Jobs count the descriptors posted, dropped jobs those of the
resets, which were posted again.

.. list-table::
   :header-rows: 1

   * - Seeds
     - Jobs per client
     - Jobs, records, dropped
     - Errors injected
     - Resets, disables, weight changes
     - Cycles
   * - 1 to 4 (``make soak-qr-ci``)
     - 16
     - 538, 379, 159
     - 35 read, 26 write, 14 bad, 15 window, 10 descriptor halts, 14 record
       halts
     - 6, 17, 193
     - 126,361
   * - 1 to 30
     - 16
     - 3,671, 2,807, 864
     - 250 read, 219 write, 114 bad, 123 window, 86 descriptor halts, 84
       record halts
     - 41, 103, 1,401
     - 929,945
   * - 101 to 103
     - 64
     - 923, 852, 71
     - 52 read, 53 write, 42 bad, 42 window, 14 descriptor halts, 18 record
       halts
     - 4, 22, 411
     - 254,472
   * - 201 to 203
     - 160
     - 2,103, 1,991, 112
     - 129 read, 122 write, 98 bad, 80 window, 39 descriptor halts, 23
       record halts
     - 5, 44, 900
     - 550,411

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
       model of the scan, landing, streaming, read ends, writes and records,
       with windows that move while their client has nothing in the unit
   * - ``test-qr-rstore``
     - ``kc_qr_rstore``
     - a model of the R store, the rank answers and the exponent choice
   * - ``test-qr-back``
     - ``kc_qr_back``
     - a model of back substitution and the x beat
   * - ``test-qr-sched``
     - ``kc_qr_sched``
     - a model of the tag, slot, served-first, weight-share and kept-slot
       rules, the deficits charged with the issue cycles, and the records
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
   * - A disable 2 to 26 cycles, or a record-error halt 0 to 23 cycles,
       after the ``TAIL`` write of a client whose descriptor read waits for
       a read ID
     - ``test_qr_disable_with_fetch_waiting`` and
       ``test_qr_halt_with_fetch_waiting``, nine placements of the stop each,
       with a reset between them. The other three clients keep 16 problems
       of 32 x 8 queued, and their reads are answered after 250 cycles,
       those of the stopped client after 3. ``TAIL`` is written while all 16
       read IDs are outstanding, one of them with another client's
       descriptor read that rose within the last 40 cycles. The stop is the
       edge at which the ``CTRL`` write completes, or the edge after the
       handshake of the failing record response. A descriptor read of the
       client whose ``ARVALID`` is first sampled high two edges or more
       after the stop fails the run. So does ``DRAINED`` missing from
       ``irq_o`` or from a ``STATUS`` read 8 cycles after the client's last
       record response or the last beat of a read that rose before the
       stop. None of the ten waiting entries may run before the enable, and
       the first descriptor read after it must start at the first entry
       that was not dispatched. A run whose read was issued before the stop
       does not test the rule and fails as well.
   * - Reset in mid-traffic and an APB access in the first cycle after reset
     - ``test_qr_reset_in_traffic``
   * - Saturation of x
     - ``test_qr_saturation``
   * - T clipped in back substitution at both ends, from an upper triangular
       A whose unit diagonal saturates x_1 to x_5
     - ``test_qr_back_substitution_clip``
   * - Rows from the seventeenth on rewritten between their scan and their
       second read, with shifts of 11 and 22, so that R, v, the rotation
       inputs, the residual sum and the residual norm all clip
     - ``test_qr_rows_change_in_flight``
   * - A read error while AR stalls, while the rest of the job's rows come
       back late, in the second read of a job alone, and among one-row jobs
       of every client
     - ``test_qr_read_error_timing``
   * - AW and W stalled until the write beat buffer is full, AW stalled in
       bursts, and write responses held back for every client
     - ``test_qr_traffic_write_stall``
   * - One client at its limit of 48 tags
     - ``test_qr_traffic_tag_limit``
   * - One client's record responses held for 4,000 cycles while 48
       one-element jobs finish, so its open records reach 32 and the next
       record waits
     - ``test_qr_traffic_record_limit``, which counts the client's records on
       AW against their responses and fails above 32 or below it
   * - One client's write responses held until it reaches its 32 open
       records, while the other clients' records must keep reaching AW and
       their responses
     - ``test_qr_traffic_held_client``
   * - A slot that ends its scan and issues four moves in consecutive cycles
       while another slot's eight-beat burst streams back to back
     - ``test_qr_traffic_landing_skid``, which fails unless at least 40
       scans end into read data that streams for 12 cycles, and the cover
       point ``skid_four_moves_c`` in the coverage run
   * - An idle client's 32 x 8 job at weight 1 while three clients saturate
       at 8:4:2:1, served as a lone slot
     - ``make qr-latency``, at equal weights and at 8:4:2:1, the worst
       injection phase of each
   * - A disable swept over the dispatch of a job, and disables while jobs
       dispatch back to back
     - ``test_qr_traffic_disable_at_dispatch``
   * - Write responses as early as AXI allows, in the cycle after the later
       of the AW and last W handshakes, so that a job's last write completes
       in the cycle of its job end
     - ``test_qr_traffic_next_cycle_responses``, which fails unless at least
       one job end meets that completion, and the cover property
       ``rec_write_with_end_c`` in the coverage run

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - Every accepted problem gets exactly one record, in ring order per
       client
     - the environment, in every top-level test, ``ring_order_a`` and
       ``rec_complete_a`` in the scheduler, and the scheduler proof
   * - No job tag or slot is held by two jobs at once, and while an enabled
       client holds no slot, two slots are kept for the clients that hold
       none
     - ``dispatch_tag_free_a``, ``dispatch_slot_open_a``,
       ``slot_ownership_a`` and ``kept_slots_a`` in the scheduler, and the
       scheduler proof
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
     - ``ar_window_a``, ``aw_window_a`` and the held-window assertions of
       the DMA (section "Window of every request"), and the bus monitor of
       the environment
   * - One write per cycle on every context, R-row, residual and landing port
     - the assertions of ``kc_qr_rot``, ``kc_qr_rstore`` and
       ``kc_qr_dma_land``
   * - The landing skid never takes a beat while it is full, and a move reads
       only an entry whose beat is in the RAM
     - the skid and entry assertions of ``kc_qr_dma_land``
   * - A context issues step j only after every older context of its slot
       has passed step j
     - the scoreboard assertions of ``kc_qr_seq_board`` and the scoreboard
       proof
   * - A client at its limit of open records holds back no record of another
       client
     - ``test_qr_traffic_held_client``
   * - A client holds at most 48 tags, each from its dispatch until the DMA
       takes its record, so at most 49 of its bound jobs have no record on AW
     - ``test_qr_traffic_tag_limit``, which counts binds against records
       presented on AW under write responses held up to 1,500 cycles

Window of every request
-----------------------

The DMA does not check a request against the window when it issues it. An
earlier version did, and answered a refusal with error beats for a
descriptor read, a read error for a row burst, a refused entry in the
response queue for a data write and an error answer without a write for a
record. None of these could be reached by legal stimulus, for the following
reasons, and they were removed:

* the ring range is checked when ``ENABLE`` is set, and the ranges of
  ``[A | b]``, R and, for ``OPCODE`` 1, x when the descriptor is parsed, so a
  job whose ranges leave the window ends ``WINDOW_ERR`` without a bind;
* ``RING_BASE``, ``RING_SIZE``, ``WIN_BASE`` and ``WIN_LIMIT`` can only be
  written while the client is drained;
* a drained client has no descriptor fetch pending or in flight, holds no job
  tag and has no record pending, while a descriptor read lasts from the fetch
  request to its last beat, a job holds its tag from dispatch until its
  record is handed to the DMA, which covers its bind, reads and data writes,
  and a record is pending from then until its write response;
* every request lies inside a checked range. A descriptor read covers ring
  entries only, a row burst never passes row m - 1, R is written as rows 0
  to n - 1, x only for ``OPCODE`` 1, and a record over its own ring entry.
  The ranges start on multiples of 32, so whole beats stay inside them.

The skid buffer of the landing RAM also lost its drop path. A row beat
enters the buffer only when it returned without error for a slot without
one, and ``RREADY`` stays low while the buffer is full, so no read error can
fail that slot before the row is written. Only a refused burst could do so.
The cover properties of the removed paths (``desc_refused_c``,
``burst_refused_c``, ``skid_dropped_c``, ``data_refused_c``,
``refused_last_c`` and ``record_refused_c``) went with them.

Assertions keep the invariant checked in every simulation.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - Property
   * - ``ar_window_a``
     - ``kc_qr_dma_rd``
     - every AR burst lies inside the window of its client
   * - ``aw_window_a``
     - ``kc_qr_dma_wr``
     - every AW beat lies inside the window of its client
   * - ``window_held_a``
     - ``kc_qr_dma_rd``
     - ``WIN_BASE`` and ``WIN_LIMIT`` of a client do not change while one of
       its descriptor reads waits at the input or is held, one of its jobs is
       bound or has reads open, or one of its bursts is held, up to the AR
       handshake
   * - ``window_held_a``
     - ``kc_qr_dma_wr``
     - ``WIN_BASE``, ``WIN_LIMIT`` and ``RING_BASE`` of a client do not
       change while one of its data beats or records waits at the input or
       is held, up to the AW handshake
   * - ``job_window_held_a``
     - ``kc_qr_dma``
     - ``WIN_BASE`` and ``WIN_LIMIT`` of a client do not change from the
       bind of one of its jobs to its last data beat, or to the end of its
       reads when they failed

Together they show that each request lies in the window the client had when
the request entered the DMA. The DMA testbench widens and narrows the window
of a client that has nothing in the unit. Copies of it that moved windows
regardless, or placed a job at the window limit, failed on the held-window
assertions and on ``ar_window_a`` and ``aw_window_a``.

Weighted sharing
----------------

The requirement on sharing is the issue share of ``make qr-fairness``: four
saturating clients weighted 4:2:1:1 with mixed sizes, where each client's
share of the issue cycles over 20,000 cycles, divided by its share of the
weights, must lie within 0.95 to 1.05. ``make qr-share`` applies the same
bound to other weights and to three clients, and follows the share through a
weight change. These bounds are the requirement's bound carried over by the
tests, not separate targets of the requirements. Each test runs in a build
folder of its own (``build/qr_share_<name>``), and the runs go in parallel
under ``make -j``.

.. list-table::
   :header-rows: 1

   * - Make target
     - Test
     - Clients and weights
     - Bound
   * - ``qr-share-equal-weights``
     - ``test_qr_share_equal_weights``
     - four, 1:1:1:1
     - 0.95 to 1.05 over 20,000 cycles
   * - ``qr-share-weights-8421``
     - ``test_qr_share_weights_8421``
     - four, 8:4:2:1
     - 0.95 to 1.05 over 20,000 cycles
   * - ``qr-share-three-clients``
     - ``test_qr_share_three_clients``
     - clients 0, 2 and 3 at 4:2:1, client 1 never enabled
     - 0.95 to 1.05 over 20,000 cycles
   * - ``qr-share-weight-change``
     - ``test_qr_share_weight_change``
     - four, 4:2:1:1, then 1:1:2:4
     - 0.90 to 1.10 in every step of 2,000 cycles from 20,000 cycles after
       the write on

Load and measurement
~~~~~~~~~~~~~~~~~~~~

The load is that of ``test_qr_weighted_issue_share`` with rings of 32
entries. A feeder tops up every loaded ring every 16 cycles with problems of
m from 1 to 64 and n from 1 to 8, drawn uniformly with a random opcode from
a generator seeded with the pair (seed, client). The memory answers after
its fixed 100 cycles, with the random backpressure switched off. The weights
are written before the clients are enabled, and the share is counted after
4,000 cycles of warm-up.

An issue is the sequencer's registered issue pulse. It is given to the
client whose problem was last bound to the issue's slot by the scheduler's
bind pulse. The ratio of client c is ``(issues_c / issues) / (weight_c /
weights)``, summed over the loaded clients only. The mean number of slots
each client held, from its bind to the sequencer's job end, is printed
beside its share.

Two counts per client are printed with the share, over the measured span:
the cycles in which the client had a job waiting and no free tag, which must
be zero on every seed, and the cycles in which no slot of the client had an
operation ready. The second shows whether a client that misses its share
lacked ready operations or lost the arbitration.

A client is loaded only while it has a job waiting for a slot. A job counts
as waiting from 400 cycles after the ``TAIL`` write that gave it to the
block, which leaves time for its descriptor fetch, until its bind. A run in
which any loaded client had no job waiting in some cycle of the measured
span fails, because its share would then say nothing about the scheduler.
With rings of 24 entries, as in ``test_qr_weighted_issue_share``, a client
with half of the weights or more can run out of waiting jobs.

The three-client test writes ``WEIGHT`` 15 to client 1, which is never
enabled, so a weight that is counted for a client without work shows up in
the other shares. No problem may be bound for client 1.

The weight-change test writes the new weights while every client has jobs
in flight and counts the share against them in 16 steps of 2,000 cycles
from the last write. The interface specification requires each ratio over
the 20,000 cycles that start 76,000 cycles after the last write to lie within
0.95 to 1.05 (Kaposvar-CHOL QR engine interface specification, section
"Weight changes"), and the test must count that window as well. The test prints
the first step from which every later step stays within 0.90 to 1.10, and
requires that step to start at most 20,000 cycles after the write. That
limit belongs to the test. Four steps before the write are printed
against the old weights, to show how far a settled share moves in one step,
and the last 20,000 cycles are printed as one window.

Every record, R row, x beat and byte of memory of these runs is compared
with the model as in the other top-level tests. After the share is counted
the feeder stops, every posted job must retire, and the end checks of
``test-qr-traffic`` follow: one job end per record, no slot held, every
client register and the interrupt lines as the model, and one record write
per retired entry. The seeds are 1401 to 1404 in the order of the table,
and ``make qr-share QR_SHARING_SEED=N`` runs them on seeds N to N + 3.

Results
~~~~~~~

Two of the four tests pass on the current RTL. The other two miss and are
listed in ``dv/known_failures.txt``. Every run counted no cycle in which a
client had a job waiting for dispatch and no free tag.

.. list-table::
   :header-rows: 1

   * - Test
     - Ratios, client 0 to 3
   * - ``test_qr_share_equal_weights``
     - 0.989, 0.981, 1.046, 0.985
   * - ``test_qr_share_weights_8421``
     - 1.030, 0.940, 0.997, 1.006 (misses)
   * - ``test_qr_share_three_clients``
     - 1.015, client 1 off, 0.982, 0.975
   * - ``test_qr_share_weight_change``
     - within 0.95 to 1.05 over the specification's window after the write,
       but every step within 0.90 to 1.10 only from 24,000 cycles after the
       write (misses the test's own limit of 20,000)

At 8:4:2:1 the weight-4 client held about four slots, and in 2,616 of the
20,000 cycles none of them had an operation ready, so its slots could not
offer its share. The ratios of this section are from the runs named in the
README's measured results.

Changed rows
------------

The specification leaves R, z, x, the residual norm, the exponents and
``SAT`` free when rows change while their problem runs, so
``test_qr_rows_change_in_flight`` checks the status, ``FAIL_COL``, the user
tag and the zero words of each record, exactly one write of every output beat
with its strobes, and the rest of memory. The new rows are written when the
second read of the row is issued, so the scan sees the old rows and the
rotation the new ones. The environment also applies the specification's
formulas to the rows as each read returned them and logs how many returned
elements of R and z differ. With a shift of 11 every input fits in 28 bits
and none differ. With a shift of 22 the inputs do not fit, and about 30
elements differ.

Coverage
--------

``make coverage`` also builds the QR testbench in Verilator and runs
``test_kc_qr``, ``test_kc_qr_clients`` and ``test_kc_qr_traffic`` on it in
``build/coverage/qr``. The measured targets are left out. The figures cover
the files of ``rtl/kc_qr.f``, the shared units included, and the target
fails under 90% line or branch coverage, when a cover property of those files
is never hit and is not listed below, or when a cover point of the following
table is never hit. ``make coverage-qr`` runs the QR part alone.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Target
   * - ``status_DONE``, ``status_RANK_DEF``, ``status_READ_ERR``,
       ``status_WRITE_ERR``, ``status_WINDOW_ERR``, ``status_BAD_DESC``
     - each seen
   * - ``fail_col_0`` to ``fail_col_7``
     - every column
   * - ``phase_0``, ``phase_1``
     - both phases
   * - ``sat``
     - a record with ``SAT`` set
   * - ``arlen_0`` to ``arlen_7``
     - every read burst length
   * - ``reads_outstanding_16``, ``writes_outstanding_32``
     - the read limit and a deep write queue
   * - ``r_interleaved``
     - read bursts of two IDs interleaved

The scheduler's ``slot_reuse_next_cycle_c`` and the sequencer's
``seq_rebind_next_c``, a slot bound again in the cycle after its job end, are
printed with their counts.

Three cover properties of the RTL belong to the four row contexts and the
landing skid, and like every other cover property they must be hit:

.. list-table::
   :header-rows: 1

   * - Property
     - Event
   * - ``skid_four_moves_c``
     - four moves of one slot in consecutive cycles against a streaming
       burst
   * - ``board_four_in_flight_c``
     - all four contexts of a slot in flight at once
   * - ``board_youngest_steps_c``
     - the youngest of four contexts issues a step

Unreachable cover properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Event
   * - ``lane_beat_clip_c``
     - ``kc_qr_rot_lane``
     - a returned element of R or z clipped to INT16
   * - ``rot_beat_clip_c``
     - ``kc_qr_rot``
     - an R beat with a clipped element
   * - ``rec_write_before_end_c``
     - ``kc_qr_sched_rec``
     - the last write of a job completed before its job end

A job's last issued operation is its last write-back, whose beat reaches the
DMA at ``QrBeatAt`` and, through the beat buffer and the write register, is
on W two cycles later at the earliest. Its response can come in the cycle
after the W handshake at the earliest, and the write completion is
registered once more, which is the cycle in which the sequencer's job end for
the same operation, ``QrDoneAt`` plus one register, reaches the scheduler. A
write completion before the job end would need a response in the cycle of
the W handshake, which AXI does not allow. A run of 12 single jobs with the
test memory's fastest responses, two cycles after W, saw the completion one
to six cycles after the job end, as the argument says.

The same argument shows that ``rec_write_with_end_c`` (the completion in the
cycle of the job end) needs a response in the cycle after the W handshake.
The test memory's own B driver, which a test can switch on, gives exactly
that response, and ``test_qr_traffic_next_cycle_responses`` uses it to reach
the property. The completion then meets the job end only when AW and W of
the job's last write are taken in their first cycle and its response waits
behind no other, so the test counts these meetings on the ports of
``kc_qr_sched_rec`` and fails without one.


magnitude M of the returned values. Because ``rnd_q`` rounds half up
and is monotonic, every returned value v with ``|v| <= M`` then gives
``rnd_q(v) >= rnd_q(-M) >= -32768``, so ``sat_16`` never changes a returned
element of R or z. The same holds for the residual norm, which is one of the
values that set q, and for x with its own shift qx. The lines that apply
these clips are excluded from the branch figure for the same reason.

The clips nevertheless have logic of their own, which implements the
``sat_16`` of the specification. Removing it would need an assertion in its
place and a change of the specification's wording.

The rotation clips of R and v (``sat_28``), the clipped rotation inputs, the
residual sum limit and the residual norm limit cannot be reached by a
problem whose rows hold still. Every rotation is orthogonal up to the
rounding of c and s, so every element stays within the largest column norm,
which the shift keeps below 2^26. They are reached by
``test_qr_rows_change_in_flight`` alone.

Formal proofs
-------------

``make formal`` proves the scoreboard ``kc_qr_seq_board``, the RAM wrapper
``kc_ram_1r1w``, the R store ``kc_qr_rstore``, the back-substitution unit
``kc_qr_back`` and the scheduler ``kc_qr_sched`` without a bound, by
induction. Each proof plays the unit's neighbours by their interface rules,
at their fixed offsets where they have them, and checks the unit against its
own record of what was issued, written, dispatched and ended. The scheduler
is proved with 4 slots, 10 tags and rings of 8 entries, on copies of the
packages made for the proof. The properties, the environment of each
proof and its limits are given in the document "Formal proofs", section
"QR engine".

Gate-level run
--------------

``make gls-qr`` runs the routed netlist of ``kc_qr`` in four states from
unknown values, with the platform's cell models and no timing, through the
same recipe as ``make gls``. ``GLS_QR_NETLIST`` selects another netlist, for
example the synthesized one. The landing buffer and the R store are simulated
with behavioural models of ``fakeram7_256x256`` and ``fakeregfile_128x64``
that have the pins of the platform's LEF and Liberty files. Both models
register the read, hold the read data while no read is made, and give unknown
read data for a read of the word being written (or, in the single-port
landing buffer, for any write cycle). An unknown enable or address makes
unknown every word that the access could reach.

The run takes two tests from ``dv/gls/test_kc_qr_gls.py``:

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_qr_reset_known``
     - every AXI valid and ready output, ``pready_o`` and ``irq_o`` known in
       reset and in each of the 64 cycles after reset is released, ``irq_o``
       low, then ID and CONFIG as the register model
   * - ``test_qr_sweep_read_error``
     - n from 1 to 8 with m of n - 1, n and n + 16, both opcodes, and a
       20 x 6 solve after the n = 4 jobs whose eleventh row is answered with
       SLVERR; every record and every byte of memory as the model, RANK_DEF
       for m < n, READ_ERR for the failing job and 24 jobs retired after it

``make gls-qr-rtl`` runs the same tests on the RTL, where they take 4,809
cycles.
