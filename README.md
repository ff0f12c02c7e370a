# Kaposvar-CHOL

Kaposvar-CHOL is a family of batched linear-algebra engines for INT16 data,
written in synthesizable SystemVerilog, each block usable alone. Four clients
share one copy of a block through their own descriptor rings in system
memory, and every block has the same register file, client rings, one
256-bit AXI4 manager and one interrupt line per client.

- `kc_chol`, release 1.0, factors symmetric positive-definite matrices of
  order 1 to 16 by Cholesky and solves them for up to four right-hand sides.
- `kc_qr`, release 1.0, solves least-squares problems of 1 to 64 rows and 1
  to 8 unknowns by Givens rotations.

## Cholesky engine

`kc_chol` reads each matrix as a packed lower triangle,
factors up to 16 matrices at once on eight 16-lane dot units and a pipelined
reciprocal square root, and writes L in INT16 with a per-matrix exponent, the
18-bit diagonal reciprocals and a completion record back to memory.

```
            APB (32-bit)                    AXI4 manager (256-bit)
                 |                                   ^ |
        +--------v--------+   descriptors   +--------+-v---------------------+
        |    kc_regs      |<--------------->|           kc_dma                |
        | 4 rings, queues |                 | 16 read contexts, landing frames|
        | windows, irq    |                 | unpacker, line, record writes   |
        +--------+--------+                 +----+---------------+------^-----+
                 | jobs                          | slot writes   |      | lines
        +--------v--------+  loads, transfers    |               |      |
        |    kc_sched     |<-------------------->|               |      |
        | DRR, 48 tags,   |                      v               v      |
        | frames, slots   |            +------------------+  +----------+----+
        +-----------------+            |  kc_slot_store   |  |    kc_seq      |
                 ^    slot released    | 16 slots x 16    |<-| scoreboard,    |
                 +---------------------| rows, 8 banks    |  | issue arbiter  |
                                       +--------+---------+  +--+--------^---+
                                                | rows          |        |
                                       +--------v---------+     |  +-----+-----+
                                       |  kc_dot_array    |<----+  | kc_rsqrt  |
                                       | 8 x 16 lanes,    |  scale | 1 per     |
                                       | 16 scale lanes   |------->| cycle     |
                                       +------------------+ pivots +-----------+
```

### Features

- Matrices of order 1 to 16, INT16 elements with an even number of fraction
  bits from 0 to 14, packed lower triangle in row-major order.
- L returned in INT16 with 15 - s + f/2 fraction bits, where s is chosen at
  load from the largest diagonal element. L is held with four guard bits
  inside the block and rounded once at writeback.
- 18-bit diagonal reciprocals with their exponents, written after L.
- Factor and solve: forward and back substitution for one to four
  right-hand sides on the same slot, solutions written over the right-hand
  sides with their fraction bits in the record.
- A pivot that is not above the client's epsilon marks only that matrix not
  positive-definite, with its column, and is never sent to the square root.
- 16 slots, eight 16-lane dot units with 20x20 multipliers and 48-bit
  accumulation, a reciprocal square root with one result per cycle, a column
  chain of 16 cycles hidden by interleaving the slots.
- Four clients, each with a descriptor ring and a 16-entry prefetch queue, an
  address window checked before every AXI request, a weight for deficit round
  robin scheduling and issue arbitration, an epsilon and an interrupt line.
- 48 job tags with two kept for every client, completion records in ring
  order per client with a phase bit per ring pass, halt and drain per client.
- APB4 register file with privilege and state rules, an instance-ID strap.
- One reset synchronizer; no port accepts a transfer while the block is in
  reset.
- A top-level parameter `NumDotUnits` (8 in the shipped block, 4, 2 or 1 for
  the routing configuration). With fewer units each column is issued in
  several passes, and every result is the same as with eight.

The interface is specified in the Kaposvar-CHOL interface specification, the
design in the Kaposvar-CHOL architecture, the tests in the Kaposvar-CHOL
top-level test plan and the review findings in the design review, all in
`doc/`. The C register header is
`sw/kc_chol_regs.h`, which includes the register map shared by both blocks,
`sw/kc_regs.h`.

## QR engine

`kc_qr` minimizes ||A x - b|| for INT16 A of m rows and n unknowns with one
right-hand side. It scans every problem for its largest column norm, shifts
the input so that norm sits just below 2^26, and applies the rows in order
to R by Givens rotations with 28-bit elements, four row contexts per slot
and 16 slots in flight on one rotation generator and one nine-lane rotation
array. It returns R and z = Q^T b in INT16 with one exponent chosen after
rounding, the residual norm, and on request x by back substitution.

```
            APB (32-bit)                    AXI4 manager (256-bit)
                 |                                   ^ |
        +--------v--------+   descriptors   +--------+-v--------------------+
        |    kc_regs      |<--------------->|          kc_qr_dma             |
        | 4 rings, queues |                 | scan, landing RAM, skid,       |
        | kc_qr_desc      |                 | beat buffer, records           |
        +--------+--------+                 +--+------+----------^----------+
                 | jobs                        |scan, |landed     | R and x beats
        +--------v--------+   bind      +------v------v---+      |
        |   kc_qr_sched   |------------>|    kc_qr_seq    |      |
        | DRR by issues,  |<------------| 4 contexts per  |      |
        | kept slots      |   job end   | slot, scoreboard|      |
        +-----------------+             +--------+--------+      |
                                                 | one issue per cycle
              +----------------+-----------------+---------+     |
              v                v                 v         v     |
        +-----------+   +-------------+   +-------------+ +------+----+
        | kc_qr_gen |-->| kc_qr_rot   |<->| kc_qr_rstore| | kc_qr_back|
        | d, rsqrt, |c,s| contexts,   |   | R RAM, sums,| | x, format |
        | newton    |   | 9 lanes     |   | exponents   | |           |
        +-----------+   +-------------+   +-------------+ +-----------+
```

### Features

- Problems of 1 to 64 rows and 1 to 8 unknowns, one 32-byte row of `[A | b]`
  per beat, R written as n beats with z, x as one beat.
- Exact column sums of squares and a per-problem shift, so small and
  full-scale inputs keep the same guard bits.
- Givens rotations with 28-bit elements and 24-bit c and s from the shared
  reciprocal square root of `kc_chol` and one Newton step on the full sum.
- Rank check against the client's epsilon, reported with the first
  rank-deficient column. R, z and the residual norm are still returned.
- Back substitution with a 48-bit x and its own exponent.
- The register file, client rings, issue arbiter, square root, FIFOs, RAM
  wrappers and reset synchronizer of `kc_chol`, shared. The QR issue rules
  sit behind parameters of the arbiter that `kc_chol` leaves at their
  defaults, so `kc_chol` behaves as before.
- 64 job tags, at most 48 per client, DRR charged with the issue cycles each
  client receives, free slots handed out by weight share after the two-slot
  guarantee, two slots kept free for a client that holds none.
- Issue cycles go first to a slot that has waited 64 cycles, then to a slot
  whose client holds no other slot, then by weight, and within a client to
  the job earliest in its ring. Every issue cycle is charged to its client's
  weight, whichever rule granted it.
- One shared pipe carries every issued operation to the datapath units.
- At most 32 open records per client, and a client at that limit, or whose
  write responses are held, never holds back the records of the others.

The interface is specified in the Kaposvar-CHOL QR engine interface
specification, the design in the Kaposvar-CHOL QR engine architecture, the
tests in the QR engine test plan, and the review findings in the QR section
of the design review, all in `doc/`. The C register header is
`sw/kc_qr_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The designs, `kc_chol.f` and `kc_qr.f` list them in compile order |
| `dv/` | Reference model, unit and top-level testbenches, test inputs |
| `doc/` | Interface specification, architecture, design review, test plan |
| `syn/` | Constraints, the layout configuration and the layout figures script |
| `sw/` | Register headers |
| `tools/` | Commands of the simulator, synthesis, layout and equivalence tools, and their versions |

## Building and testing

The test command, which CI runs on every landing, is

```
make ci
```

It runs `make lint elab`, then `make -j4 test`, then `make coverage formal
mutants`. `make lint` runs Verilator with `-Wall` and slang on the shipped
file list and on the builds with 4, 2 and 1 dot units, and checks that every
RTL file is as Verible's formatter writes it. `make elab` reads the whole
design in synthesis and refuses latches, combinational loops, and undriven or
multiply driven nets. `make test` runs the unit testbenches of the square
root, the dot array and the issue arbiter, the top-level cocotb suites on the
simulator (also from a random initial state), the top-level suite with 4, 2
and 1 dot units and the four-client and solve suites with two, against the
same model, four seeds of the constrained-random soak
and the measured targets below. For `kc_qr` the same three targets lint and
read `rtl/kc_qr.f`, and `make test` also runs the unit testbenches of the QR
units (`make test-qr-units`), the check of its model against float64 (`make
check-qr-model`), its three top-level suites (`make test-qr`, `make
test-qr-clients`, `make test-qr-traffic`), its measured targets (`make
qr-perf-batch qr-latency qr-fairness qr-accuracy`, the issue share on six
traffic seeds), the sharing tests under other weights (`make qr-share`) and
four seeds of its constrained-random soak (`make soak-qr-ci`).
The QR tests are described in the QR engine test plan. `make coverage` runs
the top-level suites of both blocks in Verilator, for `kc_chol` also on a
two-unit build, and fails for either block under 90% line or branch coverage,
when a cover point of its test plan or a cover property of its RTL is never
hit, unless the property is listed with its reason as unreachable or as
waived (`make coverage-qr` runs the QR part alone). `make formal` runs the
SymbiYosys proofs in `dv/formal/`, of both blocks. `make mutants`
applies the 70 deliberate test bugs of `dv/mutants/mutants.csv` (36 in
`kc_chol`, 34 in `kc_qr`) to copies of the RTL and fails if one survives
that is neither proved equivalent nor waived. The Python packages are
installed into `build/venv` from `dv/requirements.txt`.

The sign-off targets run outside CI. `make soak SEEDS=N` runs N seeds of the
soak, and `make soak-qr SEEDS=N` N seeds of the QR soak. `make synth DOTS=N`
synthesizes `kc_chol` with N dot units at the slow corner, and `make
synth-qr` synthesizes `kc_qr` with its units kept as modules. `make pnr
DOTS=N` and `make pnr-qr` place and route the blocks to GDS (see "Place and
route" below). `make equiv` proves the eight-unit block, synthesized unit by
unit, equal to the RTL, and `make equiv-qr` proves every module of the QR
netlist that the layout starts from equal to its RTL module. `make
equiv-layout` and `make equiv-layout-qr` prove a routed netlist equal to the
netlist its layout started from. `make gls` and `make gls-qr` simulate the
routed netlists from unknown values. `make synth-kept DOTS=4` and `make
equiv-kept DOTS=4` build and prove a `kc_chol` netlist that keeps the lanes
of its dot array as modules (see "Known issues"). The tools, their versions
and the make target each one serves are listed in the tools notes in
`tools/`.

## Measured results

Each figure was printed by the make target named beside it, with the memory
model's fixed 100-cycle latency.

### Cholesky engine

The figures are those of the shipped block (16 slots, eight dot units)
unless a count is named.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Square root, all 49,152 normalized mantissas | within 1 ulp of 18 bits | 1.000 ulp (reciprocal, at its 2^18 - 1 limit), 0.501 ulp (root) | `make test-rsqrt` |
| Orders 1 to 16 through the whole block | every element bit-exact | every element bit-exact | `make test-top` |
| The same suite with 4, 2 and 1 dot units | every element bit-exact, as with eight | every element bit-exact | `make test-top-d4`, `test-top-d2`, `test-top-d1` |
| 64 order-16 matrices, doorbell to last record write | 2,000 cycles | 1,777 cycles | `make perf-batch` |
| The same batch with two dot units | none stated | 3,824 cycles | `make perf-batch` (`perf-batch-d2`) |
| L within 2 LSB of `numpy.linalg.cholesky`, 1,000 matrices, condition up to 1,000 | 99% | 99.8% (2 misses, largest 2.50 LSB) | `make accuracy` |
| Issue share over weight share, weights 4:2:1:1, 20,000 cycles | 0.95 to 1.05 | 0.999, 1.001, 1.001, 1.000 | `make fairness` |
| Idle client's order-16 job while three clients saturate | 1.5 times idle latency | 1.06 times (worst of 10 phases) | `make latency` |
| The same with two dot units | none stated | 1.69 times | `make latency` (`latency-d2`) |
| Drain of a disabled client, net of memory time, factor and solve jobs | 2,048 cycles per job in a slot | factor jobs 3 cycles (606 whole), order-16 solves 263 cycles (1,358 whole) | `make test-clients` |
| Solve of order 16 with four right-hand sides, added slot time | none stated | 388 cycles | `make test-solve` |
| Constrained-random soak, four seeds | every seed passes | 4 of 4 seeds pass, 1,038 jobs, 249 errors injected | `make soak-ci` |
| Line and branch coverage of the RTL, and its cover properties | 90%, every cover property that can be reached | 99.6% lines, 99.1% branches, 60 of 63 cover properties hit and the other 3 shown unreachable, slot reuse in the next cycle hit 215 times (seven properties of the shared arbiter exist only under the QR parameters) | `make coverage` |
| Mutants of `kc_chol` (36 of the table's deliberate test bugs) | every one killed, proved equivalent or waived (two at most) | 35 killed, 1 proved equivalent, none waived | `make mutants` |
| Formal proofs of `kc_chol` | every proof passes | 11 of 11 (9 unbounded, 2 bounded at depths 10 and 13) | `make formal` |
| Synthesis at 3.0 ns, slow corner, eight dot units | no negative slack in the netlist or the layout estimate | +30.8 ps (the tool's layout estimate +9 ps), 644,150 cells, 98,813 um2 | `make synth` |
| Synthesis at 3.0 ns, slow corner, four dot units | no negative slack in the netlist or the layout estimate | +36.2 ps (the tool's layout estimate +55 ps), 579,626 cells, 89,589 um2 | `make synth DOTS=4` |
| Equivalence of the eight-unit block, synthesized unit by unit | every unit proved | 10 of 10 units proved | `make equiv` |
| Equivalence of the routed release netlist with its layout input | proved | proved, 673,321 cells, 39 s | `make equiv-layout` |
| Gate-level run of the routed release netlist from unknown values | every test passes, control outputs known after reset | 4 of 4 tests pass (reset, orders 1 to 16, failures up to the last column, a read error), 15,963 cycles (1,016 s) | `make gls` |

Every row was measured on the current RTL. Of the layouts below, only the
eight-unit layout comes from an earlier RTL and was not made again.

### QR engine

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Every n from 1 to 8 with m from 1 to 64 (m < n, m = n, 8, 9, 16, 17, 63, 64), opcode 0 and 1, special inputs, rank deficiency at every column, saturation, QR-01 and QR-05, registers, reset in traffic | every byte as the model | every byte as the model, 11 of 11 tests | `make test-qr` |
| QR-02 to QR-04, read errors in the first and second read and at every timing, write errors, bad descriptors and window errors, disable and drain, halts, a random four-client mix | every byte and record as the model | every byte and record as the model, 10 of 10 tests | `make test-qr-clients` |
| Four clients mixing sizes and opcodes, a weight change and a disable with jobs in flight, a read error mid-batch, each halt cause and its recovery, slots bound the cycle after their release, write stalls, the tag limit, held record responses, write responses two cycles and one cycle after the W handshake, disables at dispatch, one client held at its record limit while the others run, moves of landed rows against streaming read data | every byte and record as the model | every byte and record as the model, 14 of 14 tests | `make test-qr-traffic` |
| Drain of a disabled client holding 13 slots, net of memory time | 57,344 cycles per job | 6,677 cycles for the longest job | `make test-qr-traffic` |
| 64 problems of 32 x 8, opcode 1, one client submitting and all four enabled, doorbell to last record write | 24,000 cycles | 19,955 cycles | `make qr-perf-batch` |
| Idle client's 32 x 8 problem while three clients saturate, worst of 12 injection phases | 1.5 times idle latency (3,615 cycles) | 1.07 times (2,576 cycles) | `make qr-latency` |
| The same at weights 8:4:2 for the saturating clients and 1 for the idle client | 1.5 times idle latency (3,615 cycles) | 1.05 times (2,541 cycles) | `make qr-latency` |
| Issue share over weight share, weights 4:2:1:1, mixed sizes, 20,000 cycles, six traffic seeds | 0.95 to 1.05 on every seed | 6 of 6 seeds within, ratios 0.952 to 1.028 | `make qr-fairness` |
| The same bound under weights 1:1:1:1 and 8:4:2:1 and with three clients at 4:2:1 | 0.95 to 1.05 | 1:1:1:1 within (0.981 to 1.046), three clients within (0.975 to 1.015), 8:4:2:1 misses with 0.940 for the weight-4 client (a known failure) | `make qr-share` |
| The same bound after the weights 4:2:1:1 are written to 1:1:2:4, over the 20,000 cycles that start the specification's settling time of 76,000 cycles after the write | 0.95 to 1.05 | 0.988 to 1.012 | `make qr-share` |
| Steps of 2,000 cycles after that weight change | every step within 0.90 to 1.10 from 20,000 cycles after the write, the test's own limit | from 24,000 cycles on (a known failure) | `make qr-share` |
| Cycles in which a client had a job waiting for dispatch and no free tag, every share run | 0 | 0 in every run and for every client | `make qr-fairness`, `make qr-share` |
| Open records of one client while its write responses are held | 32 | 32, while the other three clients completed 16 jobs each | `make test-qr-traffic` |
| R and z within 2 LSB of float64 QR, 1,024 problems with condition number up to 1,000 and scales from single digits to full range | 99% of problems | 100% (largest error 0.93 LSB) | `make qr-accuracy` |
| Residual norm against float64, the same problems with b scaled like A (its largest element that of A) | within 2 LSB | largest error 0.81 LSB | `make qr-accuracy` |
| x against `numpy.linalg.lstsq`, the same problems | within the specification's bound | 1,024 of 1,024 | `make qr-accuracy` |
| Rotation generator, c and s against float64 | within the bound derived in its testbench (1.51 LSB of 2^-22) | 1.43 LSB | `make test-qr-gen` |
| Unit testbenches of the generator, rotation array, DMA, R store, back substitution, scheduler and sequencer | every check passes | every check passes | `make test-qr-units` |
| Constrained-random soak of four clients with errors, halts, disables, weight changes and resets in traffic, four seeds | every seed passes | 4 of 4 seeds pass, 386 records, 114 errors injected, 6 resets | `make soak-qr-ci` |
| The same soak, seeds 1 to 30 | every seed passes | 30 of 30 seeds pass, 3,721 jobs, 2,857 records, 250 read and 219 write errors, 114 bad descriptors, 123 window errors, 170 halts, 103 disables, 41 resets, 1,374 weight writes, 916,162 cycles | `make soak-qr SEEDS=30` |
| Mutants of `kc_qr` (34 of the table's deliberate test bugs) | every one killed, proved equivalent or waived (two at most in the table) | 29 killed, 4 proved equivalent, 1 waived (q17, its reason in the table) | `make mutants` |
| Formal proofs of the scoreboard with four contexts, R store (rows, exponent stages, exponent outcome, exponent arithmetic), RAM wrapper, back substitution, the issue arbiter under the QR parameters, and the scheduler at a reduced size (one record per job, ring order, no tag or slot held twice, kept slots free) | every proof passes, unbounded where induction closes | 9 of 9 unbounded, and the 6 cover runs reach every checked case | `make formal` |
| Line and branch coverage of the QR RTL, and its cover properties | 90%, every cover property that can be reached | 100.0% lines, 99.8% branches, 139 of 142 cover properties hit, 3 shown unreachable | `make coverage` |
| Synthesis at 3.0 ns, slow corner, with the landing-buffer and R-store macros, units kept as modules | no negative slack in the netlist or the layout estimate | +134.2 ps (the tool's layout estimate +26 ps), 444,727 cells, 68,842 um2 | `make synth-qr` |
| Equivalence of every module of that netlist with its RTL module, the modules below it as boxes | every module proved | 21 of 21 proved: the top, the nine rotation lanes one at a time, the generator, the square root, the back-substitution step, and the register file, scheduler, DMA, sequencer, rotation array, R store, back substitution and reset synchronizer | `make equiv-qr` |
| Layout to GDS at 3.0 ns (see "Place and route") | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | every net routed, 0 DRC, antenna, slew, capacitance and fanout violations, setup +79.2 ps at WC, hold +19.9 ps at BC, 479,928 cells and 5 macros | `make pnr-qr` |
| Equivalence of the routed netlist with its layout input, which is the netlist above | proved | proved, register by register, 479,928 cells, 47 s | `make equiv-layout-qr` |
| Gate-level run of the routed netlist from unknown values | every test passes, control outputs known after reset | 2 of 2 tests pass (reset, n from 1 to 8 with a read error), 4,809 cycles (510 s) | `make gls-qr` |

## Place and route

`kc_chol` passes 40,000 cells at any dot-unit count, because the slot store
alone holds some 88,000 bits in flip-flops. Its release layout therefore
uses the routing configuration with four dot units (`make pnr DOTS=4`), with
16 slots and every other resource as shipped. `kc_qr` is laid out whole
(`make pnr-qr`), from the netlist of `make synth-qr`, which keeps its units
as modules for the equivalence proof. The OpenROAD flow scripts take the
synthesized netlist to GDS at 3.0 ns, with setup timed at the slow (WC)
corner and hold at the fast (BC) corner, and with the macros placed: two
landing buffers in `kc_chol`, and one landing buffer and four R-store
register files in `kc_qr`. Both blocks have the same constraints. The port
delays are taken against a virtual clock that stands for the clock at the
external registers and follows the arrival of the clock at the registers
inside from the floorplan on. The configuration is described in the layout
configuration notes in `syn/`.

The eight-unit layout of `kc_chol` comes from an earlier RTL, before the
shared arbiter gained its QR parameters and before a stopped client's
waiting descriptor reads were withdrawn, and from a flow without the repair
after detailed route. It was not made again. The layouts of
release 1.0 of `kc_chol`, made with the port delays taken against the clock
at its port, needed about 21,900 hold buffers with four units and met setup
at WC with +229.7 ps (four units) and +94.9 ps (eight).

| Figure | Target | `kc_chol`, four dot units (release) | `kc_chol`, eight dot units | `kc_qr` |
| --- | --- | --- | --- | --- |
| Setup worst slack, total negative slack, WC | no negative slack | +74.6 ps, 0 | +126.9 ps, 0 | +79.2 ps, 0 |
| Hold worst slack, total negative slack, BC | no negative slack | +20.7 ps, 0 | +18.2 ps, 0 | +19.9 ps, 0 |
| Setup worst slack, total negative slack, BC | no negative slack | +812.5 ps, 0 | +825.9 ps, 0 | +821.1 ps, 0 |
| Hold worst slack, total negative slack, WC | no negative slack | +52.4 ps, 0 | +51.0 ps, 0 | +35.5 ps, 0 |
| Hold buffers left by repair | none stated | 10,313 (6,334 at the clock tree step, 3,975 at global route, 4 after detailed route) | 15,372 (8,767 and 6,605) | 10,545 (8,745 and 1,800, none after detailed route) |
| Cells after synthesis | none stated | 579,626 | 645,519 | 444,727 |
| Cells after routing (no fill or tap cells), macros | none stated | 673,321, 2 | 733,047, 2 | 479,928, 5 |
| Core area, utilization | none stated | 199,072 um2, 48.3% | 219,800 um2, 48.3% | 150,998 um2, 47.4% |
| Routing DRC, antenna violations, unrouted nets | 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 |
| Slew, capacitance and fanout violations | 0 | 0, 0, 0 | 0, 0, 0 | 0, 0, 0 |
| Run time and peak memory, machine shared with other jobs | none stated | 34.3 min, 8.9 GB (three cores) | 29.6 min, 9.4 GB (four cores) | 24.3 min, 6.7 GB (three cores) |

Each figure was printed by `make pnr DOTS=4`, `make pnr DOTS=8` or `make
pnr-qr`, the hold-buffer count as `hold_buffers`, and the cells after
synthesis by `make synth DOTS=4`, `make synth` and `make synth-qr`. In every
layout the worst setup path at WC runs from `pwdata_i` through the register
file to an APB output without a register, and carries hold buffers (see
"Known issues"). The macros of `kc_qr` are placed by hand where the macro
placer puts them, except one R store column (see the layout configuration
notes).

## Known issues

QR engine:

- `test_qr_share_weights_8421` misses and is listed as a known failure. At
  8:4:2:1 the weight-4 client gets 0.940 of its share against 0.95 to 1.05.
  It holds about four slots, and in 2,616 of the 20,000 cycles none of them
  had an operation ready, so its slots cannot offer its share of the issue
  port. Neither a staging context nor a move overlapped with a row's last
  step was built, and the slot hand-out by weight share was not changed.
- `test_qr_share_weight_change` misses its own step limit and is listed as a
  known failure. After the weights 4:2:1:1 are written to 1:1:2:4, every
  step of 2,000 cycles stays within 0.90 to 1.10 only from 24,000 cycles
  after the write, against the test's limit of 20,000. The specification's
  own measure, the share over the 20,000 cycles that start 76,000 cycles
  after the write, is within 0.95 to 1.05 in the same run.
- A client's debt of issue cycles saturates at 127 grants. A client whose
  aged and lone grants outrun its weight for longer is charged no more than
  that, so its share can then pass its weight.
- The issue share is specified only while the sum of the weights of the
  clients with work is at most 16 times the smallest of them. With a larger
  spread (15:15:15:1, for example) the two slots of the lightest client are
  served by the age rule more often than its weight allows, and a model of
  the arbiter gave it 1.41 times its share. No test runs such weights.
- The age limit of 64 cycles, which the shares need, raised the drain bound
  to 57,344 cycles per job and the settling time after a weight write to
  76,000 cycles.
- The R store's exponent proofs show the shift q, `FX`, the residual and
  its saturation for every input, but not that `FX` stays within 0 to 63,
  which depends on the generator's exponents and is checked in simulation
  only. `R_EXP` is formed in the sequencer and R and z are rounded in the
  rotation array, outside these proofs, and the back-substitution proof
  takes its products as free values.
- The scheduler is proved unbounded only on copies of the packages with 4
  slots, 10 tags, 4 open records per client and rings of 8 entries. The
  full-size scheduler has no proof, and the deficit round robin and the
  share rules are checked by simulation only.
- The layout has the virtual port clock of `kc_chol`, with the same
  consequences (see the Cholesky item on `clk_io` below): `clk_io` takes 264
  and 565 ps in its routed constraints, and hold repair leaves 10,545
  buffers. Its worst setup path at WC is the APB path from `pwdata_i` to
  `prdata_o`, without a register, which carries hold buffers (+79.2 ps).
- The layout flow removes registers whose outputs nothing reads, 1,369 of
  the 89,866 in the QR netlist, most of them in the descriptor queues of
  the register file. The routed netlist is still proved equal to the
  netlist the layout started from.

Cholesky engine:

- The routed netlists have not been proved equal to the RTL in one step.
  Whole-design runs on the routed netlists of two earlier builds of this
  release ended undecided, with four dot units after 2,402 s (the time
  budget) and with eight after 2,323 s (the memory budget). Both count as
  failures, and neither was repeated on the final netlists. The routed
  release netlist is proved equal to the netlist its layout started from
  (`make equiv-layout`), but that netlist is flat, and a flat netlist of
  this size is beyond the equivalence tool's guidance limit, so it has no
  proof against the RTL. The unit-by-unit proof of `make equiv` covers a
  netlist of the eight-unit block that synthesis builds unit by unit for it,
  not the flat netlist of `make synth`. Two earlier attempts to close the
  chain kept the units as modules and proved 9 of 10, with `kc_dot_array`
  undecided (at best 1,353 compare points open after 1,791 s). With the
  lanes of the dot array kept as well (`kc_dot_unit`, `kc_scale_lane`,
  `kc_dot_resbuf`), every one of the 33 modules of the four-unit netlist is
  proved (`make synth-kept DOTS=4`, then `make equiv-kept DOTS=4` for the dot
  array and its lanes, 25 of 25, `kc_dot_array` in 28 s). That netlist
  misses the clock in synthesis by 85.6 ps (the tool's layout estimate +4
  ps, 663,088 cells), so it was not laid out and the release layout still
  comes from the flat netlist. These kept builds and their proofs come from
  the RTL before stopped clients' waiting descriptor reads were withdrawn
  and before synthesis took its second gate order for `kc_chol`, and were
  not made again.
- The gate-level run uses the platform's plain flip-flop models for
  `DFFHQNx1` to `DFFHQNx3` instead of its table models, which ran about nine
  times slower. Both give an unknown output for an unknown data input.
- The sequencer's unbounded proofs use harness pipes with latencies of 2, 2,
  1 and 2 cycles in place of the units' 4, 4, 1 and 10, and give jobs to 8 of
  the 16 slots (4 with fewer dot units). The scheduler's unbounded proof runs
  on a package with 12 tags and 4 frames, and the full-size scheduler is
  proved to depth 10 only.
- The port delays are taken against the virtual clock `clk_io`, which the
  router aligns with the arrival of `clk_i` at the registers. The clock
  reaches the registers of the block over a spread of about 350 ps, and
  `clk_io` takes one early and one late latency for the whole block (320 and
  659 ps in the routed constraints of the release layout, 397 and 760 ps
  with eight units). Hold from an input port is therefore checked against
  the earliest arrival, and a path straight from an input port to an output
  port against the earliest arrival at its start and the latest at its end.
  Hold repair still leaves 10,313 buffers in the release layout (about
  21,900 with the ports against `clk_i`) and 15,372 with eight units. The
  APB path from `pwdata_i` to `prdata_o`, which has no register, carries
  some of them and sets the worst setup slack at WC in both layouts (+74.6
  and +126.9 ps).
- Solutions have a fixed format with 12 bits of headroom, so a
  well-conditioned system returns x with few fraction bits. The solve steps
  start only after the last column of L and do not overlap it.
- Three of the 63 cover properties of the RTL cannot be reached by legal
  stimulus, and `make coverage` accepts them only as listed exceptions, each
  with its reason. They (`done_same_cycle_c`, `store_read_during_write_c`,
  `store_recip_read_during_write_c`) are coincidences that the pipeline
  excludes and have no logic of their own. The arguments are written in the
  test plan, section "Unreachable cover properties", and none is proved
  formally. The DMA no longer checks each request against the window again
  before issuing it. Those refusal paths could not be reached either, because
  every range is checked before its requests and a window changes only while
  its client is drained, so they were removed with their six cover properties
  (`desc_refused_c`, `refuse_waits_c`, `burst_refused_c`, `data_refused_c`,
  `record_refused_c`, `two_frames_done_c`). Assertions check in every
  simulation that each AR and AW lies in the window of its client and that
  the window holds still while the DMA holds a request of that client (test
  plan, section "Window of every request").
- Fairness and latency are measured at eight dot units only against their
  targets. A reduced build charges every pass as one issue, while the
  scheduler's job cost stays that of eight units.
- The soak's register model takes a `WEIGHT` write as done when it is
  issued, before the APB port completes it, so a register check that reads
  `WEIGHT` in between would expect the new value too early. The four seeds
  of `make soak-ci` do not meet that case. The QR soak holds a lock across
  both. The same lock in the Cholesky soak changes its drawn traffic and
  figures, so it was left out there.
- `test_job_tags` counts a job as holding its tag from its first read of A
  to its record on AW. A tag is free again when the DMA takes the record,
  and up to five records then wait in the DMA before AW, so the count can
  pass the tag limits that the test checks by up to five and the test could
  fail on a correct design. It has not failed.
- The test environment keeps the address range of a descriptor that ends
  with `BAD_DESC` or `WINDOW_ERR` until the entry is reused, and keeps
  forbidden ranges for the whole test, so a test must not point a bad
  descriptor at memory that later jobs use. The soak keeps such descriptors
  in a scratch area. `dv/known_failures.txt` names tests, not builds, so a
  test that failed at one dot-unit count only could not be listed alone.
