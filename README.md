# Kaposvar-CHOL

Kaposvar-CHOL is a batched Cholesky factorization engine for INT16 symmetric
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

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, the tests in `doc/test_plan.rst` and the review
findings in `doc/design_review.rst`. The C register header is
`sw/kc_chol_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | The design, `kc_chol.f` lists it in compile order |
| `dv/` | Reference model, unit and top-level testbenches, test inputs |
| `doc/` | Interface specification, architecture, design review, test plan |
| `syn/` | Constraints and the layout configuration |
| `sw/` | Register header |
| `tools/` | Commands of the simulator, synthesis, layout and equivalence tools, and their versions |

## Building and testing

The test command, which CI runs on every landing, is

```
make ci
```

It runs `make lint elab`, then `make -j4 test`, then `make coverage formal
mutants`. `make lint` runs Verilator with `-Wall` and slang on the shipped
file list. `make elab` reads the whole design in synthesis and refuses
latches, combinational loops, and undriven or multiply driven nets. `make
test` runs the square-root and dot-array unit testbenches, the top-level
cocotb suites on the simulator (also once from a random initial state) and
the measured targets below. `make coverage` runs the top-level suites in
Verilator and fails under 90% line or branch coverage. `make formal` runs the
SymbiYosys proofs in `dv/formal/`. `make mutants` applies the 30 deliberate
test bugs of `dv/mutants/mutants.csv` to copies of the RTL and fails if one
survives that is neither proved equivalent nor waived. `make synth`
synthesizes the full configuration at the slow corner and is not part of
`make ci`. The Python packages are installed into `build/venv` from
`dv/requirements.txt`. The tools, their versions and the make target each one
serves are listed in `tools/README.rst`.

## Measured results

Each figure was printed by the make target named beside it, on the full
configuration (16 slots, eight dot units), with the memory model's fixed
100-cycle latency.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Square root, all 49,152 normalized mantissas | within 1 ulp of 18 bits | 1.000 ulp (reciprocal, at its 2^18 - 1 limit), 0.501 ulp (root) | `make test-rsqrt` |
| Orders 1 to 16 through the whole block | every element bit-exact | every element bit-exact | `make test-top` |
| 64 order-16 matrices, doorbell to last record write | 2,000 cycles | 1,777 cycles | `make perf-batch` |
| L within 2 LSB of `numpy.linalg.cholesky`, 1,000 matrices, condition up to 1,000 | 99% | 99.8% (2 misses, 2.12 and 2.50 LSB) | `make accuracy` |
| Issue share over weight share, weights 4:2:1:1, 20,000 cycles | 0.95 to 1.05 | 0.999, 1.001, 1.001, 1.000 | `make fairness` |
| Idle client's order-16 job while three clients saturate | 1.5 times idle latency | 1.06 times (worst of 10 phases) | `make latency` |
| Drain of a disabled client while three saturate | 2,048 cycles per job in a slot | 852 cycles for the whole drain | `make test-clients` |
| Solve of order 16 with four right-hand sides, added slot time | none stated | 388 cycles | `make test-solve` |
| Batch rate of order-16 solves with four right-hand sides | none stated | 14.96 jobs per 1,000 cycles | `make test-solve` |
| Synthesis at 3.0 ns, slow corner | no negative slack | +143 ps, 635,045 cells, 97,508 um2 | `make synth` |
| Line and branch coverage of the RTL | 90% | 99.3% lines, 98.4% branches | `make coverage` |
| Mutants (30 deliberate test bugs) | every one killed, proved equivalent or waived (two at most) | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Formal proofs | every proof passes | 6 of 6 (4 unbounded, 2 bounded at depths 10 and 13) | `make formal` |

## Known issues

- Layout has not been run. The full block has about 635,000 cells after
  synthesis, far above 40,000, and no reduced configuration for routing is
  defined yet. With four dot units a column would need several issue passes,
  which the sequencer does not have.
- The synthesis slack is taken before layout. The reset net and about 2,500
  high-fanout nets are still unbuffered there, and the netlist has not been
  checked for equivalence or simulated at gate level.
- Solutions have a fixed format with 12 bits of headroom, so a
  well-conditioned system returns x with few fraction bits. The solve steps
  start only after the last column of L and do not overlap it.
- Mutants m02 and m24 (issue-age order of the arbiter) are waived, because no
  slot waits 16 cycles in top-level traffic and the arbiter has no unit
  testbench.
- The bounded proofs reach depth 10 (scheduler) and 13 (sequencer), and the
  arbiter's grant bound is proved with four requesting slots, not sixteen.
- The drain test uses factor jobs only; the drain bound with solve jobs in
  slots has not been measured.
- The structural check warns that reads of the 48-entry tag tables and the
  40-entry tag queues can index past their ends. Tag numbers never exceed 47,
  but the tables are not padded to a power of two.
