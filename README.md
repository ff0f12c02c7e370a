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
        | windows, irq    |                 | unpacker, row and record writes |
        +--------+--------+                 +----+---------------+------^-----+
                 | jobs                          | slot writes   |      | rows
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
- A pivot that is not above the client's epsilon marks only that matrix not
  positive-definite, with its column, and is never sent to the square root.
- 16 slots, eight 16-lane dot units with 20x20 multipliers and 48-bit
  accumulation, a reciprocal square root with one result per cycle.
- Four clients, each with a descriptor ring, an address window checked before
  every AXI request, a weight for deficit round robin scheduling and issue
  arbitration, an epsilon and an interrupt line.
- Completion records in ring order per client, with a phase bit per ring pass.
- APB4 register file with privilege and state rules, an instance-ID strap.
- One reset synchronizer; no port accepts a transfer while the block is in
  reset.

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst`. The C register header is `sw/kc_chol_regs.h`.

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

The test command is

```
make lint test elab
```

`make lint` runs Verilator with `-Wall` and slang on the shipped file list.
`make test` runs the square-root and dot-array unit testbenches and the
top-level cocotb suites on the simulator. `make elab` reads the whole design
in synthesis and refuses latches, combinational loops, and undriven or
multiply driven nets. The Python packages are installed into `build/venv` from
`dv/requirements.txt`. The tools and their versions are listed in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Square root, all 49,152 normalized mantissas | 1 ulp of 18 bits | 1.000 ulp (reciprocal), 0.501 ulp (root) | `make test-rsqrt` |
| Top-level orders 1 to 16, bit-exact against the model | every element | every element | `make test-top` |

## Known issues

- The solve opcode is not built. A descriptor with opcode 1 completes with a
  bad-descriptor status.
- The structural check warns that reads of the 48-entry tag tables and the
  40-entry tag queues can index past their ends. Tag numbers never exceed 47,
  but the tables are not padded to a power of two.
