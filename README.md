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
  wait go to a four-entry hold table, and the sector pieces of a write that
  must wait go with their data to a four-entry write hold, so later
  accesses that overlap nothing pass them. A command that meets an earlier host access
  waits for it through a per-entry host wait.
- Commands: COPY, FILL and the integer operations ADD, SUB, MIN, MAX, AND,
  OR, XOR, SLL, SRL, SRA and CMPSEL on I32, U32, I64 and U64 with vector or
  scalar B, partial last sectors and zero length.
- Floating point in the full build: FADD, FSUB, FMUL and FMA on F32 and
  F64, round to nearest even with subnormals kept, canonical NaN and sticky
  flags over the elements within the length, from one fused multiply-add
  datapath per lane pair (32 in all).
- Ordering between commands: source A of a COPY or of a lane operation
  whose sector is a whole sector of the one queued command writing that
  range, with the result in the same bank, is linked to that command's
  result slot in the buffer, and a linked lane operation writes its result
  into a fresh slot. Other sources that meet an older destination, source
  B of a lane operation among them, are read from memory after that
  command is data-complete. Writes are released behind a frontier that
  stops at faults, at open or failed reads and at host waits.
- Accept-time checks: INVALID, UNSUPPORTED (floating point in the
  integer-and-move build), CONTEXT_DISABLED and REGION_FAULT against a
  64-entry region table, cancellation after a fault until HALT_CLEAR,
  SLVERR refusal when the 32-entry queue is full.
- Precise faults: READ_ERROR names the failing sector of lowest offset,
  source A when both fail at that offset.
  Slots of a command cancelled or faulted in flight are flushed once its
  reads are back and the lanes have passed it, so repeated faults never
  exhaust the buffer.
- Completion records in order through per-port record queues, ring
  producer and consumer indices, a full ring that delays only records.
- Pipelined per-port fetch walkers under an engine read-tag limit set in
  ENGINE_READ_TAGS (1 to 32), an operand buffer of 32 banks with one port
  per access kind and a reserve for the oldest command, eight skewed lane
  slices at one sector per cycle, and per-port writeback walkers that look
  four sectors ahead and read the buffer ahead of the release.
- APB registers, interrupt causes and 64-bit activity counters.
- Two builds with identical ports: `mpim_full` and `mpim_intmove`, which
  has no floating-point hardware and answers FP opcodes with UNSUPPORTED.

Source B of a lane operation does not take its data from an older
command's result in the buffer. It waits for that command to be
data-complete and reads memory. See the known issues.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build: no latch, undriven or multiply driven net per module, and no combinational loop in the flattened block at four ports |
| `make formal` | bounded proofs of the sequencer and one vault port with SymbiYosys at four ports and four queue entries |
| `make test` | model self-check, one seed each of the sequencer, operand-buffer and FMA testbenches, and the `ci` tier of `dv/tests/tests.txt` (the four-port tests); ends with `N passed, N failed` |
| `make test-full` | the same with every seed of the unit testbenches and every line of the test list, the full-size tests and target measurements included |
| `make test-top` | every line of the test list only |
| `make test-quick` | the four-port tests only |
| `make mutants` | the rows of the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) |
| `make coverage` | the four-port tests with line, branch and cover-point coverage, then `make coverage-report` |
| `make coverage-report` | line and branch coverage per build and merged, from the last run of the four-port builds; fails below 90% or on a `cp_` cover point that no test hit |
| `make model` | the two Murphi models (outside CI) |
| `make synth-<unit>` | synthesis and timing of one unit at the slow corner (outside CI) |
| `make synth` | every unit, then both builds from the units' timing models (outside CI); `doc/synthesis.rst` describes the flow |

The top-level testbench builds at the shipped size (`full`, `intmove`) and
at four ports and four commands (`full4`, `intmove4`), named in the third
column of `dv/tests/tests.txt`. The fourth column puts each test in the
`ci` tier or only in `full`. Test failures listed in
`dv/tests/known_issues.txt` are reported but do not fail `make test`.

CI runs `.ci/run` in a fresh clone with an empty home folder. Lint, elab
and formal, `make test` followed by `make coverage-report`, and the
mutants run side by side, and each step's time is printed with the total.
With six or more cores the two lint runs and the four Yosys runs of elab
run in parallel. Mutant copies keep their mutated modules as separate
classes and skip the precompiled header, so that ccache serves all but a
few files of each copy. The four-port builds are compiled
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

The figures below were measured on the RTL that lands, except where a row
says otherwise. The CI figures come from one run of `.ci/run` on a clone
of the landed RTL before its lint fix (a lint waiver moved with the
writeback's lookup port into `mpim_wb_window`), on eight cores shared with
synthesis and full-size simulation jobs (load average 10 to 20). Its lint
step failed on that waiver, and `make lint` passes after the fix, which
changes no logic.

| Result | Figure | Make target |
|---|---|---|
| Lint, both builds | no warning, no waiver without a reason (after the waiver fix) | `make lint` |
| Elaboration, both builds | no latch, undriven or multiply driven net, no loop | `make elab` |
| Bounded proofs | 11 of 11 tasks pass: sequencer at depth 18 (progress at 32), vault port at depth 12 | `make formal` |
| CI tests | model self-check, one seed of each unit testbench and 46 four-port lines pass; the three listed source-B lines fail (47 passed, 3 failed) | `make test` |
| Coverage of the four-port runs, merged | 99.3% of lines, 98.7% of branches, 123 of 123 cover points hit | `make coverage-report` |
| Full-size tests | on the landed RTL 22 `full` lines ran: `target_lanes` 1 and 2, `target_copy`, `target_host_share` 2, `target_host_share_ports` 1 and 2, `passthrough`, `random_mix` 1, `dependent_chains` 1, `forward_link`, `link_stale_producer`, `lane_link_error`, `link_held_producer`, `stream` and `copy_ring` pass; `wgap`, `lane_link`, `random_chain` 1, `target_host_share` 1, `target_host_latency`, `host_latency_phases` and `reset_traffic` 1 fail as listed. The other full-size lines were not rerun | `make test-full` |
| Sequencer testbench | about 4.8 million checks per seed, three configurations, three seeds each, with producer records checked field by field | `make test-sequencer` |
| Operand buffer testbench | two configurations, three seeds each, with the writeback reservation modelled and result links checked | `make test-opbuf` |
| FMA datapath testbench | one seed in CI: one million random binary64 and one million binary32-pair operations against C `fma`/`fmaf`, plus boundary values | `make test-fma` |
| SoftFloat vectors | 498 directed binary32 and binary64 cases, each against softfloat's result and flags | `make test` (`fp_cases`) |
| Mutants | 30 rows of deliberate test bugs: in the CI run 26 killed, M12 waived as equivalent, M20 a known survivor, and M19 and M21 untested because their test line failed its baseline in the mutant build (see the known issues); with the rows moved to seed 202 a separate run killed M19 and M21 survives as before (listed); the compiler cache served 90% of the copies' compiler calls | `make mutants` |
| CI time | 1,510 s on eight shared cores (lint 693 s and elab 937 s side by side, formal 232 s, tests 1,217 s, mutants 1,510 s); the two-core time is not known | `.ci/run` |
| Ordering protocol model | no error in 815,549 states | `make model` |
| Pipeline model | no error in 4,454,999 states with links of lane sources A and B (510 s with four threads on a loaded machine, over the time limit of `make model`); each changed link rule of the four scripts fails and the built rules pass | `make model`, `make model-pipe-scripts` |

The four performance targets of `doc/interface.rst` were measured by the
top-level tests at full size (`make test-full`) on the landed RTL. Each
missed target is in the known issues.

| Target | Figure | Limit | Test |
|---|---|---|---|
| Lanes active, 24 queued 16 KiB F32 adds, latency 100 to 250 | 96.0% (86.6% to the last record) | at least 90% | `target_lanes` seed 1 |
| The same with 8 KiB aligned operands | 96.9% (86.6% to the last record) | at least 90% | `target_lanes` seed 2 |
| Vault data-beat slots carrying data, 16 KiB copy stream | 89.8% (78.6% to the last record) | at least 85% | `target_copy` |
| Added latency of a host read with no hazard, idle | 4 cycles | at most 4 | `host_latency_phases` |
| Added latency of a host read with no hazard, under load | 16 cycles (28 and mean 5.5 in `host_latency_phases`) | at most 4 | `target_host_latency` |
| Added latency of a host read with no hazard, behind other IDs, behind a held read | 4 and 6 cycles | at most 4 | `host_latency_phases` |
| Host share of a port's data beats, 64-B accesses over eight ports | 6.0% | at least 12.5% | `target_host_share` seed 1 |
| Host share of a port's data beats, 256-B accesses over eight ports | 15.5% | at least 12.5% | `target_host_share` seed 2 |
| Host share of a port's data beats, 64-B and 256-B accesses on two ports | 24.5% and 33.1% | at least 12.5% | `target_host_share_ports` |
| Pass-through read bandwidth, 64-B reads, latency 100 to 250 | 10.4 B per cycle | none specified | `passthrough` |
| Pass-through read bandwidth, 256-B reads, latency 100 to 250 | 28.7 B per cycle | none specified | `passthrough` |
| W beat slots lost between due sectors, zero-latency copy stream | 2 | 0 | `wgap` |

Synthesis and timing at the slow corner, 1739 ps, unit by unit, as
described in `doc/synthesis.rst`. A unit built from parts takes the parts'
netlists and timing models.

| Unit | Cells | Worst slack (ps) | Worst path | Make target |
|---|---|---|---|---|
| `mpim_host_port` | 364,797 | +65.5 | host AW to host W ready, before the W streamer's single beat select | `make synth-mpim_host_port` |
| `mpim_vault_port` (one of 32) | 15,058 | +334.7 | vault R to the host port's piece | `make synth-mpim_vault_port` |
| `mpim_sequencer` | 160,195 | +127.3 | a vault port's record ready into the release pointer, before the writeback busy mask of the flush | `make synth-mpim_sequencer` |
| `mpim_regs` | 38,216 | +548.3 | APB address into the region table | `make synth-mpim_regs` |
| `mpim_fetch_walker` (one of 32) | 24,715 | +208.9 | entry run flag to the tag claim, before the lane-link change | `make synth-mpim_fetch_walker` |
| `mpim_fetch` | 871,663 | +52.7 | a walker's key into the oldest-command tree, before the lane-link change | `make synth-mpim_fetch` |
| `mpim_opbuf_bank` (one of 32) | 63,504 | +34.9 | link request into the free count | `make synth-mpim_opbuf_bank` |
| `mpim_opbuf` | 2,726,348 | -430.2 | lane result-write request through a bank to a lane read ready (input to output) | `make synth-mpim_opbuf` |
| `mpim_lanes_fma` (one of 32) | 44,220 | +334.8 | operand B into the first stage of the low-half datapath | `make synth-mpim_lanes_fma` |
| `mpim_lanes` | 2,008,539 | +104.6 | a slice's opcode into the ALU sum | `make synth-mpim_lanes` |
| `mpim_writeback` | 1,129,987 | +153.5 | command table into a walker's open-write count, before the reads ahead of the release | `make synth-mpim_writeback` |

Rows marked "before" were run on the RTL before the named change and
have not been rerun on the landed RTL; `doc/synthesis.rst` gives the
integer-and-move units.

## Known issues

Each line is a missing feature, a failing test kept in the suite, a
missed target or a weakness found by reasoning. The failing tests are also
listed in `dv/tests/known_issues.txt`.

- Source B of a lane operation is never taken from an older command's
  result in the buffer, and source A links only when the producer's
  result lies in the reader's bank. Such sources wait until the producer
  is data-complete and read memory, which is correct but serializes
  dependent lane operations through source B. The lanes end a B use by
  slot alone, so a flush could not tell whether a linked B use was
  already given back. `lane_link` and `random_chain` expect B links and
  fail on those read counts only (listed); their images, records, source
  A links and negative rounds match.
- The link cap refuses a link while a bank has only its reserve free, also
  for the oldest command still allocating, which the reserve would allow.
  The pipeline model finds no deadlock with this cap, with a cap on the
  slots held for younger commands, or with neither, at a queue of three;
  larger sizes are not model-checked.
- The whole operand buffer misses timing (`make synth-mpim_opbuf`, figure
  in the synthesis table) on the paths from a lane request through the
  target bank to a lane ready (-430.2 ps). Each lane request is decoded
  in all 32 banks and its ready is collected from all of them, and the
  request fields reach the 32 banks unbuffered in the netlist (-280.5 ps
  into the bank pins with no logic). The writeback read
  ready no longer waits for lane requests. Registered lane readies behind
  a two-entry request skid per lane reader and writer were tried
  (-185.9 ps left, on the writeback read ready), but they lengthen the lane
  read latency that the lanes checker fixes and were not landed. The block
  runs (`make synth-mpim_full`, `make synth-mpim_intmove`) have not run to
  the end, and `make pnr` has not been run.
- The host-latency target is missed under load: a 64-B host read with no
  hazard gains exactly 4 cycles idle and behind other IDs, but up to 16
  under engine load in `target_host_latency`, up to 28 (mean 5.5) in
  `host_latency_phases`, and up to 6 behind a held read. Under load nearly
  all of it lies between the first vault R beat and the host R beat (up
  to 26 cycles): the vault returns the two 32-byte halves of one 64-byte
  host beat far apart, interleaved with engine beats, and the host beat
  waits for both. Behind a held read the host AR waits up to 4 cycles in
  the accept stage for the earlier access.
- The host-share target is missed for 64-B host accesses spread over eight
  ports: 6.0% against 12.5% (`target_host_share` seed 1). Host traffic
  aimed at two ports gets 24.5% with 64-B and 33.1% with 256-B accesses
  (`target_host_share_ports`), so the vault port keeps the host's share,
  and the spread case is probably limited by the 32 host return slots of
  256 B, of which a 64-B read takes a whole one. A return buffer allocated
  in 64-B granules with host R interleaved across IDs was built and passes
  the four-port tests, but it was not run at full size or synthesized and
  has not landed.
- The W-gap test fails at full size (`wgap`) with two lost W beat slots,
  one each on two ports. Buffer reads now run ahead of the release and
  only the AW waits for it, which brought the loss from 45 slots to 2, and
  to none at four ports. The cause of the last two was not found.
- The slot flush of a stopped command now waits until none of its
  writeback reads waits for a grant. A waiting read is granted within a
  round of the bank's writeback arbiter, so the flush is delayed, not
  blocked, but this is argued and not proved: the sequencer's formal
  harness ties the writeback's busy mask to zero.
- Thirty-two reads outstanding on every port at once, a corner case of the
  requirements, cannot be reached at the default sizes: a port holds at
  most 30 engine reads and host reads hold at most 32 return slots over
  all ports. `reset_traffic` passes at four ports and fails at full size.
- A waiting host write with more than four pieces that must wait, counted
  over all waiting writes, holds the writes and descriptors behind it
  until a held piece issues. Later host accesses compare against the whole
  range of a waiting write, so one that meets only an already written
  piece waits for the whole write. `host_hold_pieces` does not reach the
  bound of four on purpose.
- A HALT_CLEAR is ordered against descriptors at the sequencer's handoff, a
  few cycles after the host port accepts the descriptor, not at the host
  port's acceptance.
- Units whose synthesis row predates a change of this work say so in
  the synthesis table: `mpim_fetch` and `mpim_fetch_walker` (one field of
  the link request), `mpim_host_port` (the W streamer's single beat
  select), `mpim_writeback` (the reads ahead of the release) and the
  sequencer (the writeback busy mask of the flush).
- `mpim_host_write.sv` (609 lines) is slightly past the 600-line guide.
- Proofs are bounded (depth 18, 32 and 12); `abc pdr` did not converge. The
  fetch-level property that every engine tag's beats reach their slot
  exactly once is checked by simulation assertions only. The link rules
  are checked by simulation assertions, the buffer testbench and the
  pipeline model only.
- CI exceeds its ten-minute aim (time in the results table). The mutant
  step sets the length, because each of the top-level rows builds its own
  four-port testbench after a cold baseline build, and Verilator lint and
  the Yosys elaboration at full size take 10 to 20 minutes each on a
  loaded machine. The two-core total has not been measured and may
  approach the two-hour limit.
- CI leaves the full-size simulations, the target measurements among
  them, to `make test-full`, and checks the shipped sizes by lint and elab
  only.
- `forward_hold` places its producers' sources at random, so their results
  rarely lie in the reader's bank and the test sees few links. Links are
  shown by `forward_link`, `lane_link`, `link_held_producer` and the
  buffer testbench. These expect exact vault read counts, so a legitimate
  link refusal would fail them. The link tests never give a slot more than
  four links, so the refusal at seven uses is reached only in the buffer
  testbench, and `link_stale_producer` cannot see at the ports whether the
  older writer's slot was still held when the reader arrived.
- The pipeline model now carries links of lane sources A and B with fresh
  result slots. Its default run found no error in 4,454,999 states, in
  510 s with four threads on a loaded machine, which is over the five
  minutes that `make model` allows, so `make model` failed its time limit
  there; its time on an idle machine has not been measured.
- The `intmove` full-size lines (`make test-full`) were not rerun on the
  landed RTL.
- `host_write_share` seed 1 on `intmove4` passes in `make test` and in a
  plain four-port build, but fails in the build that the mutant step uses
  (each mutated module kept as a class of its own, no precompiled header):
  every port gets about 780 engine beats in the window against the 1,000
  that the test requires, where the other builds give about 2,390. The
  simulated behaviour therefore depends on the build, which points to a
  value not set by reset or a race between the testbench and the design
  that has not been found. Reproduce with `BUILD_OPTS` as set in
  `dv/mutants/run_mutants.sh` and the line `host_write_share 1 intmove4 ci
  +TIMEOUT=25000`. The rows M19 and M21 now use seed 202, which passes in
  that build.
- Mutant M21 (host-share phase wrap one step later) survives, because the
  specification gives only the one-eighth floor, and M20 (first host read
  tag after reset) survives and is argued, not proved, equivalent at the
  ports. Both are in `dv/mutants/known_survivors.tsv`.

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
