Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported faults with a failing case each. A second reading of
the plan added the cases from R-14 on. The table keeps each fault, its
severity, the fix now in the design, and the test or run that covers it. Entries R-20 and
R-21 were found by the measured targets after the design was built. The
changed design (the solve opcode, the deeper prefetch queue and the line
writes) was reviewed again in the same way, which gave R-22 to R-25. The issue
passes of a reduced dot-unit count were reviewed the same way and gave R-26
to R-31. R-32 was found after the design was built and applies to both
blocks.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-01
     - Nothing produced the first pivot, so column 0 waited for a reciprocal
       that was never requested and every job hung. An order-1 job had no
       pivot at all.
     - high
     - The transfer hands the raw ``a_00`` to the sequencer, which aligns it
       as ``d_0`` and sends it through the compare to the square-root unit.
     - ``test_every_order`` and ``test_order_one`` (``make test-top``).
   * - R-02
     - A failing pivot at column j raced the issue of column j. Issued
       residuals waited forever for a reciprocal, or row j-1 was never
       captured.
     - high
     - Column j and every capture read issue only after ``d_j`` has passed.
       The epilogue captures the rows not yet captured and releases the slot.
     - ``test_failures`` (``make test-top``) and ``test_solve_failures``
       (``make test-solve``). Sequencer assertions, and the bounded proof of
       the sequencer's scoreboard (``make formal``).
   * - R-03
     - Under contention a reciprocal returned before its residuals, and
       scaling triggered by the reciprocal used stale entries.
     - high
     - The root is held per slot, and a scale command needs both the root and
       the residuals of the same column. One scale per cycle, oldest first.
     - Sequencer and dot-array assertions that a scale uses the residuals of
       its own slot and column. The write-stall run of ``make accuracy``.
   * - R-04
     - Disable and re-enable during a descriptor fetch overfilled the queue,
       ran jobs twice, or fed a rewritten ring with old descriptors.
     - high
     - Late beats are dropped, drained means nothing outstanding, enable is
       accepted only while drained, and a dispatch in the disable cycle wins.
     - ``test_disable_in_traffic`` (``make test-top``) and
       ``test_drain_time`` (``make test-clients``).
   * - R-05
     - A record write error or a refused ring access halted a client that
       could never drain, and ``HEAD`` could pass an unwritten entry.
     - high
     - Halt stops fetching and dispatching, dispatched jobs finish and write
       their records, the client drains and can be enabled again. The ring
       range is checked when enable is set.
     - ``test_descriptor_error`` and ``test_record_error`` (``make
       test-clients``).
   * - R-06
     - Records of one client on different AXI IDs completed out of order and
       ``HEAD`` passed a record still in flight.
     - medium
     - Each client's records use one AXI ID, and ``HEAD`` advances only on
       record responses.
     - ``test_response_order`` (``make test-clients``).
   * - R-07
     - INT16 storage of L between columns left about 65% of matrices with
       condition number up to 1,000 within 2 LSB.
     - high
     - L is held with four guard bits (20 bits), dot lanes are 20x20, and L
       is rounded to INT16 only at writeback.
     - ``make accuracy``, 1,000 matrices through the block.
   * - R-08
     - The batch of 64 order-16 matrices came to 1,950 to 2,060 cycles,
       because each slot held the 115-cycle read latency.
     - high
     - A landing buffer of eight frames takes the read latency out of slot
       occupancy. One context is kept for descriptor fetches.
     - ``make perf-batch``.
   * - R-09
     - Finished jobs waiting behind a long job held shared job tags until a
       quiet client found free slots but no tag.
     - medium
     - 48 tags, at most 40 per client, two kept for every client holding
       fewer than two.
     - ``test_job_tags`` (``make test-clients``).
   * - R-10
     - The idle client's worst-phase latency reached about 1.7 times its idle
       latency.
     - medium
     - A client with fewer than two slots and frames is served first, a
       pending descriptor fetch takes the next free context, and scaling is
       oldest first.
     - ``make latency``, ten injection phases.
   * - R-11
     - The drain bound relied on the issue age rule alone.
     - medium
     - Pivots reach the square-root unit only through the scale stage, one per
       cycle, oldest first, and the specification states the bound.
     - ``test_drain_time`` (``make test-clients``).
   * - R-12
     - The reciprocal store and the residual buffer broke the 4,096-bit array
       rule.
     - medium
     - Both are split into arrays of at most 4,096 bits.
     - The memory report of ``make synth``.
   * - R-13
     - Every doorbell on a running client would have returned PSLVERR,
       because ``TAIL`` was locked with the ring registers.
     - medium
     - Only base, size and window are locked. ``TAIL`` can be written at any
       time.
     - ``test_registers`` (``make test-top``) and ``test_register_access``
       (``make test-clients``).
   * - R-14
     - Two clients each holding 16 tags behind a long solve could block the
       safety client's dispatch for about 450 cycles.
     - high
     - Two tags are kept for every client that holds fewer than two, and a
       client may take a further tag only while those remain free.
     - ``test_job_tags`` (``make test-clients``).
   * - R-15
     - With 16 tags per client the one-client batch of 64 matrices could not
       keep enough jobs in flight to finish within 2,000 cycles.
     - high
     - 48 tags, of which one client may hold 40.
     - ``make perf-batch``.
   * - R-16
     - After a record write error, later records were suppressed while their
       jobs' results had been written. Restarting at ``HEAD`` then parsed a
       record as a descriptor and solved a job twice.
     - high
     - After the error every dispatched job still writes its record and
       ``HEAD`` advances past all of them. ``FAIL_INDEX`` keeps the first
       failed entry, and enable resumes at the first undispatched entry.
     - ``test_record_error`` (``make test-clients``).
   * - R-17
     - The two-slot guarantee let a low-weight client win frame after frame
       while its loads were in flight, breaking the issue shares.
     - medium
     - Frames count towards the two, and a job served under the guarantee is
       charged to the client's deficit.
     - ``make fairness`` and ``test_weighted_clients`` (``make
       test-mutants``).
   * - R-18
     - The asynchronous reset was released to every flop directly, so flops
       could leave reset on different edges.
     - high
     - A reset synchronizer releases the whole block on one edge, and
       ``pready_o`` and the AXI handshake outputs stay low until then.
     - ``test_reset_in_traffic`` (``make test-top``) and
       ``test_reset_busy`` (``make test-clients``).
   * - R-19
     - A reduced layout with four dot units has no schedule for a column of 16
       rows, and eight slots alone exceed 40,000 flip-flops.
     - medium
     - The top takes a dot-unit count of 8, 4, 2 or 1, and a column is issued
       in one pass per group of banks that holds a needed row. The layout
       uses a reduced count (see the README, section "Layout").
     - ``make test-top-d1``, ``test-top-d2``, ``test-top-d4``,
       ``test-clients-d2`` and ``test-solve-d2``, and ``make pnr``.
   * - R-20
     - One descriptor read of about four entries in flight per client, with
       a round trip of about 115 cycles, fed about one matrix every 29 cycles
       and left slots idle. The batch took 2,408 cycles.
     - high
     - The prefetch queue holds 16 entries and refills eight at a time.
     - ``make perf-batch``.
   * - R-21
     - Each captured row of L was written with its own one or two partial
       writes, so an order-16 matrix made 26 data writes for nine lines of L.
     - medium
     - Lines of packed L are assembled from the issue reads and each is
       written once.
     - ``make perf-batch`` (writes per matrix) and every bit-exact memory
       check.
   * - R-22
     - A descriptor read that fails on its fifth beat could dispatch its first
       four entries while the specification dropped the whole read and named
       its first entry in ``FAIL_INDEX``.
     - medium
     - Already held back by the ring engine until the read's last beat. The
       rule is now stated in the specification.
     - ``test_descriptor_error`` (``make test-clients``).
   * - R-23
     - A weight-1 client holding 40 order-16 solve jobs could not drain in
       2,048 cycles while the others saturate, because its jobs run one or
       two at a time.
     - medium
     - The bound is stated per job in a slot, and the drain time is stated to
       grow with the number of dispatched jobs.
     - ``test_drain_time`` and ``test_drain_time_solve`` (``make
       test-clients``).
   * - R-24
     - The specification left open whether ``SAT`` counts clips in rows that
       a ``NOT_PD`` job never returns, which L writes are made, what a
       backward ``TAIL`` write does, a descriptor beat in the cycle of a
       disable, and overlaps of a job's outputs with its own or later inputs.
     - medium
     - Each rule is stated in the specification.
     - ``test_failures``, ``test_disable_in_traffic`` (``make test-top``) and
       the bus monitor's write checks.
   * - R-25
     - The architecture did not describe where right-hand sides live in a
       slot or how a back step reads a column of L.
     - low
     - Described in the architecture, section "Solve".
     - ``make test-solve``.
   * - R-26
     - With one dot unit, a weight-1 client disabled while two order-16 solves
       with four right-hand sides hold its slots needs about 232 grants per
       job and about 3,300 cycles to release them, against a flat bound of
       2,048 cycles.
     - medium
     - The specification states the bound as 16,384 / D cycles per job in a
       slot for a build with D dot units, which is 2,048 at eight.
     - ``test_drain_time`` and ``test_drain_time_solve`` at each count
       (``make test-clients-d2``, and by hand at 1 and 4).
   * - R-27
     - At eight units every pass is both first and last and no group is
       skipped, so a pass-logic fault (for example the pivot lookahead sent
       with the wrong group at two units) passes every eight-unit test and
       would be routed and proved equivalent.
     - medium
     - The top-level, four-client and solve suites also run at reduced
       counts against the same model, coverage is measured on a two-unit
       model as well, and the pass-logic mutants run at two units.
     - ``make test`` (the ``-d1``, ``-d2`` and ``-d4`` targets), ``make
       coverage`` and mutants m35 to m40.
   * - R-28
     - Read literally, the needed-row rule gives the last column one pass, so
       an order-1 matrix would issue for a row that does not exist and an
       order-16 matrix would take 16 issues at eight units.
     - low
     - The last column is never issued. It is scaled from its root alone, as
       in the eight-unit design.
     - ``seq_passes_left_a`` and ``test_every_order`` at every count.
   * - R-29
     - At one unit the last pass of a column with six or more passes arrives
       after the root, so the 16-cycle column chain grows to 17 to 19 cycles.
     - low
     - The 16-cycle chain and the latency table are stated for eight units.
       Reduced builds carry no throughput or latency target.
     - ``make perf-batch`` and ``make latency``, which print the two-unit
       figures.
   * - R-30
     - The scheduler charges ``n - 1`` issues per factor job while the
       arbiter charges every pass, so the two accounts differ at reduced
       counts.
     - low
     - The specification keeps the scheduler's job cost for every count and
       counts the issue shares in passes. The fairness target applies to the
       eight-unit block.
     - ``make fairness``.
   * - R-31
     - The pass field cannot take its width from a top-level parameter, and a
       group index of ``log2(8 / D)`` bits is empty at eight units.
     - low
     - The pass field is sized for eight groups in ``kc_pkg``, and the
       sequencer and the dot array refuse any count other than 8, 4, 2 or 1
       at elaboration.
     - ``make lint`` at every count.
   * - R-32
     - Client 0 was disabled 3 cycles after a doorbell while the other
       clients' slow reads held all 16 read IDs. Its descriptor read of six
       entries, waiting in the DMA for an ID, rose on AR 141 cycles after the
       disable, and ``DRAINED`` waited for its beats. A read waiting in the
       register file's request stage went out in the same way, in both
       blocks.
     - medium
     - The request stage of the register file and the descriptor stage of
       the DMA drop a request whose client is no longer enabled and report
       it to the ring, which clears its in-flight state. No descriptor read
       of a stopped client rises on AR after the edge of the stop, and the
       specification gives the edge of ``DRAINED``.
     - ``test_disable_with_fetch_waiting`` and
       ``test_halt_with_fetch_waiting`` (``make test-clients``), and
       ``test_qr_disable_with_fetch_waiting`` and
       ``test_qr_halt_with_fetch_waiting`` (``make test-qr-clients``).

QR engine
---------

The plan of the QR engine was reviewed in the same way before design work,
which gave QR-01 to QR-05. The changed plan, with wider elements, the
pre-shift of the square-root input, the format of x and the fixed offsets of
every issued operation, was reviewed again by a reviewer who read only the
requirements and the plan, which gave QR-06 to QR-18. QR-19 was found by a
NumPy model of the first plan's number formats before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - QR-01
     - With a fixed internal scale, A = [[3, 1], [4, 2]] returned R_01 and
       R_11 about 50 and 100 LSB off, because small elements kept no bit
       below the output LSB.
     - high
     - The slot scans its rows first and shifts the input so the largest
       column norm sits just below the top of the element range. The residual
       norm shares the exponent.
     - ``test_qr01_small_elements`` and ``test_qr_special_inputs`` (``make
       test-qr``).
   * - QR-02
     - Three clients took all 16 slots with 32 x 8 problems, and an idle
       client's job waited about 3,500 cycles for a slot.
     - high
     - While any enabled client holds no slot, two slots are kept free for
       the clients that hold none.
     - ``test_qr02_idle_client`` (``make test-qr-clients``) and the latency
       target (``make qr-latency``).
   * - QR-03
     - A slot rebound to another client's m = 3, n = 8 job wrote the old
       job's R rows 3 to 7.
     - high
     - An empty flag per R row, set at bind. An empty row is written as zeros
       and takes no part in the exponent.
     - ``test_qr03_slot_rebind`` (``make test-qr-clients``).
   * - QR-04
     - A move into a free context and an all-zero row's residual had no fixed
       write cycle, so they could meet other writes on the context and
       residual ports.
     - medium
     - Both are issued operations with the rotation's write offsets. The
       landing read of a move is reserved at issue and a meeting row beat
       waits in a one-entry skid buffer.
     - ``test_qr04_full_load_zero_rows`` (``make test-qr-clients``) and the
       one-write-per-cycle assertions of the rotation array and the R store.
   * - QR-05
     - A column [32767, 32767, 32767, 32767, 462] returned R_00 = 32,768
       after rounding, which was clipped and set the saturation flag.
     - low
     - The exponent is chosen after rounding the largest element and moves
       one step coarser when it rounds out of range.
     - ``test_qr05_column_near_limit`` (``make test-qr``).
   * - QR-06
     - A slot rebound to a job with empty R rows read those rows from the RAM
       at writeback, with the previous client's values in them.
     - high
     - The writeback read carries the row's empty flag and the rotation
       array sends a zero beat. The bind clears flops only, never the RAM.
     - ``test_qr03_slot_rebind`` and the rotation array's assertion that an
       empty row's beat is zero.
   * - QR-07
     - Moves could issue before the scan had reported the shift, so early
       rows were shifted by a stale value.
     - medium
     - Moves and all-zero rows issue only after the slot's shift is known.
     - ``test_qr_sizes`` (``make test-qr``), every problem of more than one
       burst.
   * - QR-08
     - Writeback reads and the first back-substitution step could issue
       before the exponent result was written.
     - medium
     - Both wait for the exponent result at I+22 of ``QrExp``.
     - ``test_qr_sizes`` with ``OPCODE`` 1, and the sequencer's own
       testbench (``make test-qr-seq``).
   * - QR-09
     - With m = 17 and an all-zero row 0, the entry of row 0 was never freed
       by a move, so row 16 was never read again. No free point of an entry
       or a context was stated.
     - medium
     - A landing entry is free from I+21 of the move or all-zero row that
       reads it. A context is free once the write-back of its last operation
       is seen.
     - ``test_qr_special_inputs`` and ``test_qr04_full_load_zero_rows``.
   * - QR-10
     - Two clients could hold all 32 job tags behind a long problem, so an
       idle client found a kept slot but no tag.
     - medium
     - None needed. The tag rule of ``kc_chol`` keeps two tags for every
       client that holds fewer than two, so an idle client always finds a
       tag.
     - ``test_qr02_idle_client`` and ``make qr-latency``.
   * - QR-11
     - The specification stated no drain bound for a disabled client.
     - medium
     - The specification states 16,384 cycles per job that holds a slot,
       counted as in ``kc_chol``.
     - ``test_qr_traffic_disable_drain`` (``make test-qr-traffic``).
   * - QR-12
     - The targets and the accuracy limits appeared in neither document.
     - medium
     - The architecture lists the targets, and the specification states and
       derives the bound on x.
     - ``make qr-perf-batch``, ``make qr-latency``, ``make qr-fairness`` and
       ``make qr-accuracy``.
   * - QR-13
     - The claim of 16 significant bits in x was one bit too loose, because
       the estimate lies between 2^26 and 2^28.
     - low
     - The specification states the range of the estimate and the condition
       with 2^11.
     - None, a wording fix of the specification.
   * - QR-14
     - A ``WRITE_ERR`` record does not tell whether x was written.
     - low
     - No change. The specification states that every output of such a job
       must be treated as lost.
     - ``test_qr_write_errors`` (``make test-qr-clients``).
   * - QR-15
     - A job whose x output overlaps its own R output had no stated
       outcome.
     - low
     - The order of those writes is free.
     - None, the outcome is free.
   * - QR-16
     - Rows that change between the scan and the second read give a result
       that matches neither input.
     - low
     - The results of such a problem are free, and it still completes with
       one record.
     - None, the outcome is free.
   * - QR-17
     - The x array and the scan's column sums were over the 4,096-bit array
       limit.
     - low
     - Both are split by column.
     - ``make elab`` and the storage table of the architecture.
   * - QR-18
     - Nothing computed the output shift of x, and no path carried the record
       fields to the scheduler.
     - low
     - The back-substitution unit keeps the largest ``|X_i|`` and qx, and the
       record fields travel with the job end.
     - ``test_qr_sizes`` with ``OPCODE`` 1.
   * - QR-19
     - With the first plan's 24-bit elements and 20-bit c and s, about 3% of
       random problems with condition number up to 1,000 had an element of
       R or z more than 2 LSB from float64 QR.
     - high
     - Elements are 28 bits and c and s carry 22 fraction bits, which left
       every element within 0.6 LSB on the same kind of problems.
     - ``make check-qr-model`` and ``make qr-accuracy``.

The change to four row contexts per slot, with the issue rules, tags and
record path that came with it, was reviewed by a reviewer who had no part in
it and read the requirements and the changed plan, which gave QR-20 to
QR-24. With two contexts the issue port was busy in 97% to 99.9% of cycles
under the mixed load of the share tests, but each client's slots offered
barely more than its share, so the shares followed the slots each client
held (1.538 for the weight-1 client at 8:4:2:1).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - QR-20
     - Slot 0 ends its scan and issues four moves in consecutive cycles
       while slot 1's eight-beat burst streams. With one skid entry and
       ``rready`` held high, the beat that meets the second reserved read is
       lost. Giving the beat priority instead makes a move read its entry a
       cycle late, and its context write meets the next operation's.
     - high
     - A move's landing read is reserved at issue. A meeting beat goes into
       the one-entry skid and ``rready`` is low while the skid is full. A row
       counts as landed only once its beat is in the RAM.
     - ``test_qr_traffic_landing_skid`` (``make test-qr-traffic``), the
       cover points ``skid_four_moves_c``, ``board_four_in_flight_c`` and
       ``board_youngest_steps_c``, and the assertions that the skid never
       overflows and that a move reads only a landed entry.
   * - QR-21
     - At 8:4:2:1 with the idle client at weight 1, its 32 x 8 job needs 287
       issues at one cycle in 15, about 4,305 cycles, against about 2,350 on
       an idle engine, which is 1.8 times against 1.5.
     - high
     - A slot whose client holds no other slot is served ahead of the
       weighted pick. It gains at most one slot's rate, and a saturating
       client holds two slots or more, so the shares do not change. Its
       grants are charged to its client like any other (QR-25).
     - ``make qr-latency``, also at 8:4:2:1 with the idle client at weight
       1, worst of its injection phases.
   * - QR-22
     - A weight-4 client's 64 x 8 job at its ring head takes about 4,000
       cycles even when its job is served first, while its other slots
       finish about 17 jobs of 16 x 4 behind it. With 24 tags per client it
       stops dispatching and loses about 10% of its share.
     - high
     - 64 tags, at most 48 per client. Open records keep their own limit of
       32 per client, and a client at that limit never holds back another
       client's record.
     - The share tests' count of cycles with a waiting job and no free tag,
       zero on every seed, and ``test_qr_traffic_held_client``
       (``make test-qr-traffic``).
   * - QR-23
     - The budgets counted 257 issues for a 32 x 8 solve where moves, rotation
       steps, reciprocals, the root, the exponents, back steps and writeback
       reads make 287, eight chains per row where the move makes nine, and a
       doubled offer for every problem, while n of 1 and 2 gain little.
     - low
     - Budgets corrected to about 19,500 cycles for the batch and about
       2,350 for the idle latency. A client still short of ready operations
       would get a staging context or a move overlapped with its row's last
       step.
     - ``make qr-perf-batch``, and the share tests' count of cycles in which
       a client has no operation ready.
   * - QR-24
     - The units table still named two row contexts per slot.
     - low
     - Corrected.
     - None needed.

The share runs on the RTL with four contexts found QR-25. The change that
fixed it, a longer QR age limit and every grant charged to its client, was
reviewed by a reviewer who had no part in it and read the requirements, the
changed architecture and the specification, which gave QR-26 to QR-29.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - QR-25
     - With four contexts the issue port was busy in every cycle and the 16
       slots always had work, so many slots reached the age limit of 16
       cycles. Aged grants, one per slot whatever the weight, then decided
       much of the share. At 8:4:2:1 the weight-1 client got 1.659 of its
       share, and at 1:1:1:1 the shares followed the slots held (0.912 to
       1.055).
     - high
     - The QR arbiter serves a slot by age only after 64 cycles, and every
       grant, by age, as a lone slot or by weight, is charged to its
       client's credit. A grant beyond the credit becomes a debt of up to
       127 grants that later rounds pay. The drain bound and the settling
       time were derived again.
     - ``make qr-share`` and ``make qr-fairness``, the arbiter testbench's
       share test with every slot asking (``make test-arb``), and the proof
       ``kc_seq_arb.prove_qr``.
   * - QR-26
     - At 15:15:15:1 the lightest client's two slots reach the age limit
       about every 65 to 80 cycles, more than its weight allows, its debt
       stays at 127 and a model of the arbiter gives it 1.41 times its
       share, while the specification promised the share for any weights.
     - medium
     - The specification promises the share only while the sum of the
       weights of the clients with work is at most 16 times the smallest.
       The README lists the limit.
     - None. No test runs weights outside the stated range.
   * - QR-27
     - The settling time counted a debt of 127 grants as 508 cycles, but
       debt is paid only at reloads, one weight a round, while aged grants
       add to it. A model gave 3,234 cycles at 8:4:2:1, which put the total
       at 74,018 cycles against the stated 72,000.
     - medium
     - The payback is bounded from the weight range of QR-26 (4,006
       cycles), and the settling time is 76,000 cycles.
     - ``test_qr_share_weight_change`` (``make qr-share``), whose window
       starts 76,000 cycles after the write.
   * - QR-28
     - A disabled client's job in its writeback phase waits for write
       credits that other clients' beats hold while the subordinate holds
       WREADY low. Those cycles counted toward the drain bound, and a
       writeback operation that waits for a credit leaves the age order, so
       the bound did not hold for a slow subordinate.
     - low
     - The specification does not count cycles in which the job waits for
       a read ID or a place in the write-data buffer that other clients'
       requests hold.
     - ``test_qr_traffic_disable_drain`` (``make test-qr-traffic``) with the
       100-cycle memory.
   * - QR-29
     - The specification said that only aged and lone grants beyond the
       credit become debt, while the arbiter also charges a weighted grant
       in a round that no requesting client could open with credit.
     - low
     - The specification says that a grant beyond the credit becomes debt
       whichever rule gave it.
     - The arbiter testbench's cycle model (``make test-arb``).
