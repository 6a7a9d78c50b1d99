# Mansoura-PIM

Mansoura-PIM is a near-memory vector engine for the base die of an
HBM4-class stack. It takes host traffic on a 512-bit AXI4 slave port,
passes ordinary accesses through to 32 vault controllers on 256-bit AXI4
master ports, and executes 64-byte command descriptors that the host
writes into a command aperture. Commands run strictly in order on operands
held in a 256 KiB tagged operand buffer, and each command gets one
completion record, in order, in a ring in memory. Configuration and the
region table are on APB. The target is ASAP7 at 575 MHz on one clock.

```
            host AXI4 slave (512)                      APB
                    |                                   |
            +----------------+   descriptors   +-----------------+    +-----------+
            | mpim_host_port |---------------->| mpim_sequencer  |<-->| mpim_regs |--> irq_o
            +----------------+                 +-----------------+    +-----------+
               |  sector pieces                  | command table, release frontier
               v                                 v
  +---------------------------+   +------------+------------+----------------+
  | mpim_vault_port x32       |<--| mpim_fetch | mpim_lanes | mpim_writeback |
  | AR/R/AW/W/B per vault     |-->| walkers    | 8 slices   | walkers        |
  +---------------------------+   +------------+------------+----------------+
               |                        | alloc, fill    | lookup, read, write
       vault AXI4 masters (256) x32     v                v
                                  +------------------------------------------+
                                  | mpim_opbuf: 32 banks x 4 RAMs of 64x256  |
                                  +------------------------------------------+
```

## Features

What the current RTL does, as exercised by the tests listed below:

- Host pass-through: INCR bursts of 64-byte beats split at sector
  boundaries onto the vault ports, responses in order per AXI ID, SLVERR
  for illegal bursts and aperture misuse.
- Commands: COPY, FILL and the integer operations ADD, SUB, MIN, MAX, AND,
  OR, XOR, SLL, SRL, SRA and CMPSEL on I32, U32, I64 and U64 with vector or
  scalar B, partial last sectors and zero length.
- Accept-time checks: INVALID, UNSUPPORTED (floating point in the
  integer-and-move build), CONTEXT_DISABLED and REGION_FAULT against a
  64-entry region table, cancellation after a fault until HALT_CLEAR,
  SLVERR refusal when the 32-entry queue is full.
- Completion records in order through per-port record queues, ring
  producer and consumer indices, a full ring that delays only records.
- Every operand sector requested at accept through per-port fetch walkers
  under 15 engine read tags per port, a slot table with a reserve for the
  oldest command, eight skewed lane slices at one sector per cycle, and
  per-port writeback walkers behind a write-release frontier.
- Floating point in the full build: FADD, FSUB, FMUL and FMA on F32 and
  F64, round to nearest even with subnormals kept, canonical NaN and sticky
  flags over the elements within the length, from one fused multiply-add
  datapath per lane pair (32 in all), four per slice.
- APB registers, interrupt causes and 64-bit activity counters.
- Two builds with identical ports: `mpim_full` and `mpim_intmove`, which
  has no floating-point hardware and answers FP opcodes with UNSUPPORTED.

The hazard filter, forwarding between commands and the drain of commands
cancelled by a read error are not built. See the known issues.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build: no latch, undriven or multiply driven net per module, and no combinational loop in the flattened block at four ports |
| `make test` | model self-check, unit testbenches of the sequencer, operand buffer and FMA datapath, and the top-level test list; ends with `N passed, N failed` |
| `make test-top` | the top-level test list only (`dv/tests/tests.txt`) |
| `make mutants` | the enabled rows of the mutant table `dv/mutants/mutants.tsv` |
| `make model` | the two Murphi models (outside CI) |

CI runs `.ci/run`, which is `make lint elab mutants test`. It uses
Verilator 5.052, slang, Yosys with `read_slang`, GCC and Python 3 as
installed on the project's machine image, and fails if one is missing.
`make model` needs the Debian package `rumur`. The SoftFloat cross-check
of the reference model (`dv/model/mpim_model_softfloat.py`) needs
`softfloatpy` from PyPI and is not part of CI.

The register header for software is `include/mpim_regs.h`. The interface
is specified in `doc/interface.rst`, the unit contracts in
`doc/microarchitecture.rst`, the design review in `doc/design_review.rst`
and the tests in `doc/test_plan.rst`.

## Measured results

| Result | Figure | Make target |
|---|---|---|
| Lint, both builds | no warning, no waiver without a reason | `make lint` |
| Elaboration, both builds | no latch, undriven or multiply driven net, no loop | `make elab` |
| Top-level tests | 32 of 41 pass; the 9 failures are the known issues below | `make test-top` |
| Sequencer testbench | about 1.1 million checks per seed, three builds | `make test-sequencer` |
| Operand buffer testbench | about 1.1 million checks per seed, two sizes | `make test-opbuf` |
| FMA datapath testbench | one million random binary64 and one million binary32-pair operations per seed against C `fma`/`fmaf`, plus boundary values | `make test-fma` |
| Mutants of the sequencer, operand buffer and FMA datapath | 11 of 11 killed | `make mutants` |
| Ordering protocol model | no error in 815,549 states | `make model` |
| Pipeline model | no error in about 9.9 million states | `make model` |

The four performance targets of `doc/interface.rst` (lanes active, vault
data-beat slots, host read latency, host share of a port) have not been
measured yet.

Synthesis and timing at the slow corner, 1739 ps, were run unit by unit
with `make synth-<unit>` on the RTL as it stood during this session,
before its last sequencer and lanes changes, so they need a rerun. `make synth` itself has not run to the end.

| Unit | Cells | Worst slack (ps) | Worst path |
|---|---|---|---|
| `mpim_vault_port` (one of 32) | 13,187 | +321 | host AW valid to ready |
| `mpim_sequencer` | 121,071 | +14 | record ready into the record pipeline |
| `mpim_regs` | 37,387 | +575 | APB address into the region table |
| `mpim_fetch` | 668,206 | -125 | head pointer to the allocation request, no flop between |
| `mpim_writeback` | 1,076,989 | +19 | head and tail pointers to the lookup request |
| `mpim_host_port` | 160,835 | -152 | vault read data into the return buffer's write data |
| `mpim_lanes_fma` (one of 32) | 44,220 | +335 | B operand into the first stage |
| `mpim_lanes` | 1,986,252 | +60 | read-ahead queue pointer into the FMA first stage |
| `mpim_opbuf_lookup_xbar` | 43,563 | -36 | writeback lookup request to ready, no flop between |
| `mpim_opbuf_bank` (one of 32) | 13,291 | +586 | slot index into the map clear |

## Known issues

Each line is a missing feature, a failing test kept in the suite, a
missed target or a weakness found by reasoning.

- The hazard filter is not built, so overlapping host accesses, and host
  accesses that meet command ranges, are not ordered. The tests
  `host_rw`, `reset_traffic` seeds 1 and 2 and `random_mix` seeds 1 to 4
  fail for that reason; the same tests with `+HOST_DISJOINT` pass.
- Forwarding between commands, and the ordering of a command's reads
  behind an older command's writes to the same sectors, are not built. A
  command that reads what an older command in flight writes can read the
  old data. Tests keep dependent commands apart until this lands.
- Slots of a command that faults on a read error, and of commands
  cancelled while their reads were in flight, are not drained. Each such
  fault leaves slots allocated, and repeated faults exhaust the buffer and
  hang the engine (`read_error_repeat` fails for that reason).
- The reset test reaches 15 engine reads outstanding per port, but not 32
  on every port at once: that needs 17 host pieces in flight on each of 32
  ports, and the host port's return buffer holds 32 pieces in all.
- The directed subnormal, overflow and NaN vectors from softfloatpy in
  `dv/tests/cases` are not generated yet; FP is checked against C
  `fma`/`fmaf` in the FMA testbench and against the reference model in
  `fp_ops`.
- The four performance targets are not measured.
- Timing is missed on the first attempt in `mpim_fetch` (-125 ps),
  `mpim_host_port` (-152 ps) and the operand buffer's lookup crossbar
  (-36 ps), and at the block level by -389 ps on the AW handshake between
  the host port and a vault port, which needs a register slice. The
  operand buffer's access crossbar (48 readers, each choosing among 128
  RAM words of 256 bits) did not fit in 24 GB during synthesis, so it has
  no figure and `make synth` does not finish. The block is about 4.9
  million cells without that crossbar, far more than the flow can place
  and route whole.
- The host port's read return buffer can lower a vault port's RREADY for
  a cycle when two ports write one buffer bank, which also stalls engine
  data on that port. It cannot deadlock, because return space is reserved
  when the read is accepted.
- Host writes leave the host port at one vault beat per cycle, half the
  host port's rate.
- A writeback walker writes at best one sector every nine cycles per port,
  and a fetch walker drops an allocation request without a handshake when
  its command is cancelled. Neither is checked against a target yet.
- Only the mutants of the units with their own testbenches (sequencer,
  operand buffer, FMA datapath) run in CI. The rows of the other units are
  in the table but each needs a rebuild of the top-level testbench, which
  is too slow for CI as it stands.
- The top-level testbench build takes several minutes, so CI exceeds its
  ten-minute aim.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | the RTL, `mpim_full.f` and `mpim_intmove.f` |
| `dv/tb`, `dv/tests` | top-level testbench and test list |
| `dv/model` | C reference model called over DPI |
| `dv/unit` | unit testbenches |
| `dv/sva` | bound assertion checkers |
| `dv/murphi` | Murphi models |
| `dv/mutants` | mutant table and scripts |
| `dv/models` | simulation model of the RAM macro |
| `syn/` | elaboration, synthesis and timing scripts, and the SDC |
| `doc/` | specification and design documents |
| `include/` | register header |
