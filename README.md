# Kaposvar-CHOL

Release 1.0. Kaposvar-CHOL is a batched Cholesky factorization engine for INT16 symmetric
positive-definite matrices of order 1 to 16, written in synthesizable
SystemVerilog. Four clients share one copy through their own descriptor rings
in system memory. The block reads each matrix as a packed lower triangle,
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

## Features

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

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, the tests in `doc/test_plan.rst` and the review
findings in `doc/design_review.rst`. The C register header is
`sw/kc_chol_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, `kc_chol.f` lists it in compile order |
| `dv/` | Reference model, unit and top-level testbenches, test inputs |
| `doc/` | Interface specification, architecture, design review, test plan |
| `syn/` | Constraints, the layout configuration and the layout figures script |
| `sw/` | Register header |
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
and the measured targets below. `make coverage` runs the top-level suites in
Verilator, on the shipped block and on a two-unit build, and fails under 90%
line or branch coverage or when a cover point of the test plan is never hit.
`make formal` runs the SymbiYosys proofs in `dv/formal/`. `make mutants`
applies the 36 deliberate test bugs of `dv/mutants/mutants.csv` to copies of
the RTL and fails if one survives that is neither proved equivalent nor
waived. The Python packages are installed into `build/venv` from
`dv/requirements.txt`.

The sign-off targets run outside CI. `make soak SEEDS=N` runs N seeds of the
soak. `make synth DOTS=N` synthesizes the block with N dot units at the slow
corner. `make pnr DOTS=N` places and routes it to GDS (see "Place and route"
below). `make eqcheck` proves the eight-unit block, synthesized unit by unit,
equal to the RTL, and `make eqcheck-layout` proves a routed netlist equal to
the netlist its layout started from. `make gls` simulates the routed netlist
of the release layout from unknown values. The tools, their versions and the
make target each one serves are listed in `tools/README.rst`.

## Measured results

Each figure was printed by the make target named beside it, on the shipped
block (16 slots, eight dot units) unless a count is named, with the memory
model's fixed 100-cycle latency.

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
| Line and branch coverage of the RTL, and its cover properties | 90%, every cover property that can be reached | 99.5% lines, 98.6% branches, 57 of 66 cover properties hit and the other 9 shown unreachable, slot reuse in the next cycle hit 206 times | `make coverage` |
| Mutants (36 deliberate test bugs) | every one killed, proved equivalent or waived (two at most) | 35 killed, 1 proved equivalent, none waived | `make mutants` |
| Formal proofs | every proof passes | 11 of 11 (9 unbounded, 2 bounded at depths 10 and 13) | `make formal` |
| Synthesis at 3.0 ns, slow corner, eight dot units | no negative slack | +69.6 ps, 642,388 cells, 98,591 um2 | `make synth` |
| Synthesis at 3.0 ns, slow corner, four dot units | no negative slack | +118.7 ps, 577,421 cells, 89,213 um2 | `make synth DOTS=4` |
| Equivalence of the eight-unit block, synthesized unit by unit | every unit proved | 10 of 10 units proved | `make eqcheck` |
| Equivalence of the routed release netlist with its layout input | proved | proved, 671,278 cells, 29 s | `make eqcheck-layout` |
| Gate-level run of the routed release netlist from unknown values | every test passes, control outputs known after reset | 4 of 4 tests pass (reset, orders 1 to 16, failures up to the last column, a read error), 15,963 cycles | `make gls` |

## Place and route

The block passes 40,000 cells at any dot-unit count, because the slot store
alone holds some 88,000 bits in flip-flops. The release layout therefore uses
the routing configuration with four dot units (`make pnr DOTS=4`), with 16
slots and every other resource as shipped. The OpenROAD flow scripts take the
synthesized netlist to GDS at 3.0 ns, with setup timed at the slow (WC)
corner and hold at the fast (BC) corner, and with the two landing-buffer
macros placed. The full eight-unit block was taken through the same flow
from the same RTL and also reached GDS. The configuration is described in
`syn/README.rst`.

| Figure | Target | Four dot units (release) | Eight dot units |
| --- | --- | --- | --- |
| Setup worst slack, total negative slack, WC | no negative slack | +229.7 ps, 0 | +94.9 ps, 0 |
| Hold worst slack, total negative slack, BC | no negative slack | +20.8 ps, 0 | +18.8 ps, 0 |
| Cells after synthesis | none stated | 577,421 | 642,388 |
| Cells after routing (no fill or tap cells), macros | none stated | 671,278, 2 | 737,539, 2 |
| Core area, utilization | none stated | 198,302 um2, 48.7% | 219,066 um2, 48.5% |
| Routing DRC, antenna violations, unrouted nets | 0 | 0, 0, 0 | 0, 0, 0 |
| Slew, capacitance and fanout violations | 0 | 0, 0, 0 | 0, 0, 0 |
| Run time and peak memory on four cores | none stated | 17.4 min, 8.6 GB | 21.4 min, 9.4 GB |

Each figure was printed by `make pnr DOTS=4` or `make pnr DOTS=8`.

## Known issues

- The routed netlists have not been proved equal to the RTL in one step.
  Whole-design runs on the routed netlists of two earlier builds of this
  release ended undecided, with four dot units after 2,402 s (the time
  budget) and with eight after 2,323 s (the memory budget). Both count as
  failures, and neither was repeated on the final netlists. The routed release netlist is
  proved equal to the netlist its layout started from (`make
  eqcheck-layout`), but that netlist is flat, and a flat netlist of this size
  is beyond the equivalence tool's guidance limit, so it has no proof against
  the RTL. The unit-by-unit proof of `make eqcheck` covers a netlist of the
  eight-unit block that synthesis builds unit by unit for it, not the flat
  netlist of `make synth`.
- The gate-level run uses the platform's plain flip-flop models for
  `DFFHQNx1` to `DFFHQNx3` instead of its table models, which ran about nine
  times slower. Both give an unknown output for an unknown data input.
- The sequencer's unbounded proofs use harness pipes with latencies of 2, 2,
  1 and 2 cycles in place of the units' 4, 4, 1 and 10, and give jobs to 8 of
  the 16 slots (4 with fewer dot units). The scheduler's unbounded proof runs
  on a package with 12 tags and 4 frames, and the full-size scheduler is
  proved to depth 10 only.
- Input minimum delays of 50 ps are taken against an ideal clock, while the
  clock arrives inside the block about 475 ps later, so hold repair adds
  about 21,900 buffers at the inputs. The constraints do not yet model the
  clock latency at the external registers.
- Solutions have a fixed format with 12 bits of headroom, so a
  well-conditioned system returns x with few fraction bits. The solve steps
  start only after the last column of L and do not overlap it.
- Nine of the 66 cover properties of the RTL cannot be reached by legal
  stimulus, and `make coverage` accepts them only as listed exceptions, each
  with its reason. Six are window refusals of the DMA or need one
  (`desc_refused_c`, `refuse_waits_c`, `burst_refused_c`, `data_refused_c`,
  `record_refused_c`, `two_frames_done_c`), because every range is checked
  before and a window changes only while its client is drained. The refusal
  paths are kept, since the interface specification requires every request
  to be checked again before it is issued, so they ship without a test that
  reaches them. The other three (`done_same_cycle_c`,
  `store_read_during_write_c`, `store_recip_read_during_write_c`) are
  coincidences that the pipeline excludes and have no logic of their own.
  The arguments are written in the test plan, section "Unreachable cover
  properties", and none is proved formally.
- Fairness and latency are measured at eight dot units only against their
  targets. A reduced build charges every pass as one issue, while the
  scheduler's job cost stays that of eight units.
- The test environment keeps the address range of a descriptor that ends
  with `BAD_DESC` or `WINDOW_ERR` until the entry is reused, and keeps
  forbidden ranges for the whole test, so a test must not point a bad
  descriptor at memory that later jobs use. The soak keeps such descriptors
  in a scratch area. `dv/known_failures.txt` names tests, not builds, so a
  test that failed at one dot-unit count only could not be listed alone.
