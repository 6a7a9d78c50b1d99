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
- Hazard filter: every host access is checked against every earlier
  command's ranges and every earlier host access in flight. Reads that must
  wait go to a four-entry hold table, and writes of up to 256 B that must
  wait go with their data to a two-entry write hold, so later accesses that
  overlap nothing pass them. A command that meets an earlier host access
  waits for it through a per-entry host wait.
- Commands: COPY, FILL and the integer operations ADD, SUB, MIN, MAX, AND,
  OR, XOR, SLL, SRL, SRA and CMPSEL on I32, U32, I64 and U64 with vector or
  scalar B, partial last sectors and zero length.
- Floating point in the full build: FADD, FSUB, FMUL and FMA on F32 and
  F64, round to nearest even with subnormals kept, canonical NaN and sticky
  flags over the elements within the length, from one fused multiply-add
  datapath per lane pair (32 in all).
- Ordering between commands: a COPY whose source sector is a whole sector
  of the one older command writing that range, with the result in the
  same bank, is linked to that command's result slot in the buffer. Other
  sources that meet an older destination are read from memory after that
  command is data-complete. Writes are released behind a frontier that
  stops at faults, at open or failed reads and at host waits.
- Accept-time checks: INVALID, UNSUPPORTED (floating point in the
  integer-and-move build), CONTEXT_DISABLED and REGION_FAULT against a
  64-entry region table, cancellation after a fault until HALT_CLEAR,
  SLVERR refusal when the 32-entry queue is full.
- Precise faults: READ_ERROR names the lowest failing sector, A before B.
  Slots of a command cancelled or faulted in flight are flushed once its
  reads are back and the lanes have passed it, so repeated faults never
  exhaust the buffer.
- Completion records in order through per-port record queues, ring
  producer and consumer indices, a full ring that delays only records.
- Pipelined per-port fetch walkers under an engine read-tag limit set in
  ENGINE_READ_TAGS (1 to 32), an operand buffer of 32 banks with one port
  per access kind and a reserve for the oldest command, eight skewed lane
  slices at one sector per cycle, and per-port writeback walkers that look
  four sectors ahead.
- APB registers, interrupt causes and 64-bit activity counters.
- Two builds with identical ports: `mpim_full` and `mpim_intmove`, which
  has no floating-point hardware and answers FP opcodes with UNSUPPORTED.

Lane operations do not take a source from an older command's result in
the buffer. They wait for that command to be data-complete, which the
specification allows. See the known issues.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build: no latch, undriven or multiply driven net per module, and no combinational loop in the flattened block at four ports |
| `make formal` | bounded proofs of the sequencer and one vault port with SymbiYosys at four ports and four queue entries |
| `make test` | model self-check, the sequencer, operand-buffer and FMA testbenches, and the `ci` tier of `dv/tests/tests.txt` (every four-port test, every target measurement and one full-size random test); ends with `N passed, N failed` |
| `make test-full` | the same with every line of the test list |
| `make test-top` | every line of the test list only |
| `make test-quick` | the four-port tests only |
| `make mutants` | the rows of the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) |
| `make coverage` | the four-port tests with line, branch and cover-point coverage, then `make coverage-report` |
| `make coverage-report` | line and branch coverage per build and merged, from the last run of the four-port builds; fails below 90% or on a `cp_` cover point that no test hit |
| `make model` | the two Murphi models (outside CI) |
| `make synth-<unit>` | synthesis and timing of one unit at the slow corner (outside CI) |
| `make synth` | every unit, then the block from the unit netlists (outside CI) |

The top-level testbench builds at the shipped size (`full`, `intmove`) and
at four ports and four commands (`full4`, `intmove4`), named in the third
column of `dv/tests/tests.txt`. The fourth column puts each test in the
`ci` tier or only in `full`. Test failures listed in
`dv/tests/known_issues.txt` are reported but do not fail `make test`.

CI runs `.ci/run`. Lint, elab and formal run in sequence, beside `make
test` followed by `make coverage-report`, and beside the mutants, and each
step's time is printed with the total. The four-port builds are compiled
with coverage, so their tests also measure it. It uses Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, GCC and Python 3
from the project's machine image, installs ccache from Debian, and fails
if a tool is missing.
`make model` needs the Debian package `rumur`. The directed floating-point
vectors in `dv/tests/cases` come from `gen_fp_cases.py`, which needs
`softfloatpy` from PyPI; the generated files are committed, so CI does not
run the generator.

The register header for software is `include/mpim_regs.h`. The interface
is specified in `doc/interface.rst`, the unit contracts in
`doc/microarchitecture.rst`, the design review in `doc/design_review.rst`
and the tests in `doc/test_plan.rst`.

## Measured results

| Result | Figure | Make target |
|---|---|---|
| Lint, both builds | no warning, no waiver without a reason | `make lint` |
| Elaboration, both builds | no latch, undriven or multiply driven net, no loop | `make elab` |
| Bounded proofs | 11 of 11 tasks pass: sequencer at depth 18 (progress at 32), vault port at depth 12 | `make formal` |
| Top-level tests | 99 runs; 89 pass, and the 10 failures are the known issues below (six missed targets and the reset case at full size) | `make test-top` |
| Sequencer testbench | about 3.1 million checks per seed | `make test-sequencer` |
| Operand buffer testbench | about 1.3 million checks per seed, two configurations | `make test-opbuf` |
| FMA datapath testbench | one million random binary64 and one million binary32-pair operations per seed against C `fma`/`fmaf`, plus boundary values | `make test-fma` |
| SoftFloat vectors | 498 directed binary32 and binary64 cases, each against softfloat's result and flags | `make test-top` (`fp_cases`) |
| Mutants | 30 rows of deliberate test bugs: 25 killed, M12 waived as equivalent (`dv/mutants/waived.tsv`), M14, M19, M20 and M21 survive and are known issues | `make mutants` |
| Ordering protocol model | no error in 815,549 states | `make model` |
| Pipeline model | no error in about 9.9 million states | `make model` |

The four performance targets of `doc/interface.rst` were measured by the
top-level tests on the RTL that lands. Each missed target is in the known
issues.

| Target | Figure | Limit | Test (`make test-top`) |
|---|---|---|---|
| Lanes active, 24 queued 16 KiB F32 adds, latency 100 to 250 | 79.8% | at least 90% | `target_lanes` seed 1 |
| The same with 8 KiB aligned operands | 81.2% | at least 90% | `target_lanes` seed 2 |
| Vault data-beat slots carrying data, 16 KiB copy stream | 78.6% | at least 85% | `target_copy` |
| Added latency of a host read with no hazard | 30 cycles | at most 4 | `target_host_latency` |
| Host share of a port's data beats, 64-B accesses | 6.9% | at least 12.5% | `target_host_share` seed 1 |
| Host share of a port's data beats, 256-B accesses | 16.8% | at least 12.5% | `target_host_share` seed 2 |
| Pass-through read bandwidth, 64-B reads, latency 100 to 250 | 10.3 B per cycle | none specified | `passthrough` |
| Pass-through read bandwidth, 256-B reads, latency 100 to 250 | 28.4 B per cycle | none specified | `passthrough` |
| W beat slots lost between due sectors, zero-latency copy stream | 1 | 0 | `wgap` |

Synthesis and timing at the slow corner, 1739 ps, were run unit by unit
on the RTL that lands, where they finished. `make synth` has not run to the
end, and the other units have no figure for this RTL.

| Unit | Cells | Worst slack (ps) | Worst path | Make target |
|---|---|---|---|---|
| `mpim_sequencer` | 146,070 | +144.5 | record ready into the release frontier | `make synth-mpim_sequencer` |
| `mpim_vault_port` (one of 32) | 15,755 | +371.2 | | `make synth-mpim_vault_port` |
| `mpim_opbuf_bank` (one of 32) | 38,248 | +4.0 | result-write request to lane read ready | `make synth-mpim_opbuf_bank` |
| `mpim_fetch_walker` (one of 32) | 21,763 | +253 | input to the claim output | `bash syn/run.sh mpim_fetch_walker` |
| `mpim_writeback` | 918,435 | +158.3 | command table into a walker's open-write count | `make synth-mpim_writeback` |

## Known issues

Each line is a missing feature, a failing test kept in the suite, a
missed target or a weakness found by reasoning.

- Forwarding of a source from an older command's unwritten result is not
  built. A command whose source range meets an older command's destination
  range waits until that command is data-complete and reads memory, which
  is correct but serializes dependent commands. The link rules, including
  the same-cycle use check, are in `doc/microarchitecture.rst`.
- The lane target is missed: 79.8% of the window on 24 queued 16 KiB F32
  adds and 81.2% with 8 KiB aligned operands, against 90% (`target_lanes`).
  The cause has not been analysed yet.
- The copy target is missed: 78.6% of vault data-beat slots carry data
  against 85% (`target_copy`).
- The host-share target is missed for 64-B host accesses: 6.9% of the
  weakest port's data beats against 12.5% (`target_host_share` seed 1).
  With 256-B accesses the share is 16.8%. The 64-B figure is probably
  limited by the host port's own pass-through rate rather than by the vault
  port's arbitration, which the test does not separate.
- The host-latency target is missed: a host read with no hazard gained up to
  30 cycles against 4 (`target_host_latency`, idle, under 24 queued adds,
  behind a held read and behind other IDs). The test reports only the
  largest figure, so the phase that sets it is not known yet.
- The W-gap test loses one W beat slot between two due sectors on one port
  of a zero-latency copy stream (`wgap`).
- Thirty-two reads outstanding on every port at once, a corner case of the
  requirements, cannot be reached at the default sizes: a port holds at
  most 30 engine reads and host reads hold at most 32 return slots over
  all ports. `reset_traffic` passes at four ports (32 on every port) and
  fails at full size, where it is listed.
- A host write that must wait stays in the write issue stage, because its
  data follows on W, so later writes and descriptors wait behind it. The
  specification lets later accesses that overlap nothing pass.
- A HALT_CLEAR is ordered against descriptors at the sequencer's handoff, a
  few cycles after the host port accepts the descriptor, not at the host
  port's acceptance.
- `make synth` has not run to the end. The host port, the whole fetch, the
  lanes and the registers have no synthesis figure for this RTL, so the timing
  fixes of the host return path (-152 ps before), the host AW slice (-389
  ps before) and the fetch head path (-125 ps before) are not confirmed.
  `make pnr` has not been run.
- The fetch did not shrink: one walker is 21,763 cells, so 32 walkers are
  about 700,000 cells before the shared logic, against 668,206 for the
  whole earlier fetch. About half of a walker is the selection of command
  fields, including the 64-bit FILL scalar. The lanes dispatcher still
  selects whole command fields through a 32-way selection.
- The writeback W buffers are flops, 12 beats per port (98,304 flops in
  all), because the buffer is written and read in the same cycle.
- `mpim_host_port.sv` is about 920 lines of logic and is not yet split.
- Proofs are bounded (depth 18, 32 and 12); `abc pdr` did not converge. The
  fetch-level property that every engine tag's beats reach their slot
  exactly once is checked by simulation assertions only.
- Coverage is not in CI. On the seven quick integer-and-move tests it was
  95.4% of lines and 96.9% of branches, which excludes the floating-point
  RTL (`make coverage`).
- The full four-port build (`full4`) takes about eight minutes, because of
  the 32 FMA datapaths, so the quick mutant runs use `intmove4`.
- CI exceeds its ten-minute aim: the full-size testbench builds take about
  ten minutes each and the target tests run tens of thousands of cycles.
- Four mutant rows survive their tests and are listed in
  `dv/mutants/known_survivors.tsv`, which reports them without failing the
  run: M14 (interrupt clear on a write to another register), M19 (host AW
  grant, not exercised by `copy_ring`), M20 (first host read tag after
  reset, one cycle only) and M21 (host-share ratio). Each needs a test that
  kills it.
- The testbench does not check host reads of the completion ring, because
  the model's count of acknowledged records is never updated.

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
