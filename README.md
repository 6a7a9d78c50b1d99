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
  for illegal bursts and aperture misuse. Read data returns through a
  buffer of 64-B granules (256 by default, `HostReturnGranules`) reserved
  per sector piece when the piece is issued, so a read longer than the
  buffer streams through it, with read bursts of different IDs
  interleaved on R and the oldest read of an ID cutting through.
- Hazard filter: every host access is checked against every earlier
  command's ranges and every earlier host access in flight. A read that
  must wait moves to its own hold entry (one per read burst the port can
  accept), and the sector pieces of a write that must wait go with their
  data to a four-entry write hold, so later accesses that overlap nothing
  pass them. Reads of one ID issue in acceptance order, past reads
  answered with an error. A command that meets an earlier host access
  waits for it through a per-entry host wait.
- Commands: COPY, FILL and the integer operations ADD, SUB, MIN, MAX, AND,
  OR, XOR, SLL, SRL, SRA and CMPSEL on I32, U32, I64 and U64 with vector or
  scalar B, partial last sectors and zero length.
- Floating point in the full build: FADD, FSUB, FMUL and FMA on F32 and
  F64, round to nearest even with subnormals kept, canonical NaN and sticky
  flags over the elements within the length, from one fused multiply-add
  datapath per lane pair (32 in all).
- Ordering between commands: source A of a COPY, and source A or a vector
  source B of a lane operation, whose sector is a whole sector of the one
  queued command writing that range, with the result in the same bank, is
  linked to that command's result slot in the buffer, and a lane operation
  whose source A is linked writes its result into a fresh slot. Every use
  that a link adds is given back under the reader's map key, so a flush of
  a cancelled reader gives back only the uses it still holds. Other
  sources that meet an older destination are read from memory after that
  command is data-complete. Writes are released behind a frontier that
  stops at faults, at open or failed reads and at host waits.
- Accept-time checks: INVALID, UNSUPPORTED (floating point in the
  integer-and-move build), CONTEXT_DISABLED and REGION_FAULT against a
  64-entry region table, cancellation after a fault until HALT_CLEAR,
  SLVERR refusal when the 32-entry queue is full. A descriptor is ordered
  against HALT_CLEAR, CTX_ENABLE and region-table writes from the host
  port's acceptance, and counts for STATUS.BUSY from the cycle after it.
  Such an APB write is held with PREADY low until the descriptors accepted
  before it are checked, and the command aperture takes no write meanwhile.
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
  slices at one sector per cycle whose buffer accesses the lanes' issue
  stage places without sub-bank clashes, so the buffer never refuses them
  and a slot named by both sources is read once, and per-port writeback
  walkers that look four sectors ahead and read the buffer ahead of the
  release.
- APB registers, interrupt causes and 64-bit activity counters.
- Two builds with identical ports: `mpim_full` and `mpim_intmove`, which
  has no floating-point hardware and answers FP opcodes with UNSUPPORTED.

A source whose producer's result lies in another bank than the reader's
sector is not linked. It waits for the producer to be data-complete and
reads memory. See the known issues.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build: no latch, undriven or multiply driven net per module, and no combinational loop in the flattened block at four ports; the modules instanced once per port (`syn/elab.sh` names them) are read once per parameter set |
| `make formal` | bounded proofs of the sequencer and one vault port with SymbiYosys at four ports and four queue entries |
| `make formal-engine` | bounded proofs of the assembled engine (sequencer, fetch, operand buffer, writeback and four vault ports, COPY and FILL) with `abc bmc3`, outside CI; undecided at the depths set (known issues) |
| `make test` | model self-check, one seed each of the sequencer, operand-buffer and FMA testbenches, and the `ci` tier of `dv/tests/tests.txt` (the four-port tests); ends with `N passed, N failed` |
| `make test-full` | the same with every seed of the unit testbenches and every line of the test list, the full-size tests and target measurements included |
| `make test-top` | every line of the test list only |
| `make test-quick` | the four-port tests only |
| `make mutants` | the rows of the mutant table `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies); fails on every survivor that is not waived |
| `make coverage` | the four-port tests with line, branch and cover-point coverage, then `make coverage-report` |
| `make coverage-report` | line and branch coverage per build and merged, from the last run of the four-port builds; fails below 90% or on a `cp_` cover point that no test hit |
| `make model` | the two Murphi models on two threads each (`MURPHI_THREADS`), outside CI; the pipeline model's default run is cut to fit five minutes (`doc/interface.rst` says what it leaves out) |
| `make synth-<unit>` | synthesis and timing of one unit at the slow corner (outside CI) |
| `make synth` | every unit, then both builds from the units' timing models (outside CI); `doc/synthesis.rst` describes the flow |
| `make pnr UNIT=<module> [PARAMS="Name=value ..."]` | layout of one unit with the OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/mpim.sdc`, then the check of routing, router DRC and setup and hold slack at WC and BC (outside CI); `doc/layout.rst` describes it |
| `make pnr-gate` | the flat netlist of the integer-and-move block at four ports and four commands: reset from X in Icarus with the ASAP7 cell models, and one top-level test in Verilator (outside CI) |

The top-level testbench builds at the shipped size (`full`, `intmove`) and
at four ports and four commands (`full4`, `intmove4`), named in the third
column of `dv/tests/tests.txt`. The fourth column puts each test in the
`ci` tier or only in `full`. A line listed in `dv/tests/known_issues.txt`
does not fail the run when its FAIL line ends as the entry expects (for
example `8 errors` or `hung after`) and its first error contains the
entry's text. Any other outcome of a listed line fails, a pass included,
and so does an entry marked `?`, whose failure was never recorded on this
RTL (the full-size lines of `reset_traffic`, `target_host_latency`,
`host_latency_phases`, `cross_bank_link`, `link_flush` and
`reserve_links`).

CI runs `.ci/run` in a fresh clone with an empty home folder. Lint, elab
and formal run beside `make test` followed by `make coverage-report`. With
six or more cores `make mutants` runs beside them as well, and the two
lint runs and the four Yosys runs of elab run in parallel. With fewer cores
the mutants start when lint, elab and formal end. Each step's wall time
and processor time are printed with the totals and the load average. Mutant copies keep their mutated modules as separate
classes and skip the precompiled header, so that ccache serves all but a
few files of each copy. The four-port builds are compiled
with coverage, so their tests also measure it. It uses Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, eqy, GCC and Python 3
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
says otherwise. The CI figures come from one run of `.ci/run` on a fresh
clone of the landed RTL before its last documentation and mutant-table
commits (line numbers only), on eight cores shared with other builds.

| Result | Figure | Make target |
|---|---|---|
| Lint, both builds | no warning, no waiver without a reason | `make lint` |
| Elaboration, both builds | no latch, undriven or multiply driven net, no loop | `make elab` |
| Bounded proofs | 11 of 11 tasks pass: sequencer at depth 18 (progress at 32), vault port at depth 12; the engine tasks of `make formal-engine` are undecided (known issues) | `make formal` |
| CI tests | model self-check, one seed of each unit testbench and the four-port lines of the ci tier: 111 passed, 17 failed, every failure listed (links to a result in another bank, the four-port W-gap line, and the host reads beside streaming bursts of `host_return_interleave` and `host_return_share`) | `make test` |
| Coverage of the four-port runs, merged | 99.5% of lines, 98.7% of branches, 123 of 123 cover points hit | `make coverage-report` |
| Full-size tests | 15 chosen lines on the RTL before the retiming of the return buffer and the write acceptance (not rerun at full size since): 12 pass (`target_lanes` 2 and 5, `target_copy`, `target_host_share` 1 and 2, `passthrough`, `host_multi_id` and `host_return_laps` on both builds, `host_error_read_order` on `intmove`, `host_waiting_reads` on `full`) and `target_lanes` 1, 3 and 4 fail (listed). The other lines of the full tier were not run on this RTL | `make test-full` |
| Sequencer testbench | about 4.8 million checks per seed, three configurations, three seeds each, with producer records checked field by field (small configuration, seed 1, on the landed RTL) | `make test-sequencer` |
| Operand buffer testbench | two configurations, three seeds each, with clash-free lane requests, the writeback reservation behind lanes and fills, result links, and source B links read crossed and given back under the reader's key (all six runs pass on the landed RTL) | `make test-opbuf` |
| FMA datapath testbench | one seed in CI: one million random binary64 and one million binary32-pair operations against C `fma`/`fmaf`, plus boundary values | `make test-fma` |
| SoftFloat vectors | 498 directed binary32 and binary64 cases, each against softfloat's result and flags | `make test` (`fp_cases`) |
| Mutants | 31 rows of deliberate test bugs. In the CI run of the whole table 28 were killed, M20 was proved equivalent by eqy, and M12 and M21 are waived with their reasons | `make mutants` |
| CI time | six cores (the run's affinity), shared with a synthesis run: lint 576 s, elab 372 s, formal 194 s, tests 1,838 s, mutants 2,583 s beside them; 2,583 s in all with 9,966 s of processor time. Two cores (`taskset -c 0,1`, on an RTL four rounds older, at load average 13 to 31 with swap in use): 10,370 s with 10,535 s of processor time, over the one-hour aim even on processor time alone. A two-core run of this round's RTL was started and stopped, because a four-port build in it was killed for memory while other builds ran, so the two-core time of the landed RTL is not known | `.ci/run` |
| Ordering protocol model | no error in 815,549 states, 20 s with two threads at load average about 25 | `make model` |
| Pipeline model | links across banks, per-use release, and faults with flushes in one script; default run cut to fit five minutes: no error in 355,456 states, 60 s with two threads at load average about 25, and 117 s for the whole target; each changed rule of the seven scripts fails and the built rules pass (489 s) | `make model`, `make model-pipe-scripts` |
| Layout of one vault port | 25,591 cells, 3,014 um2, no router DRC violation, every net routed; worst slack WC setup +67.6 ps, WC hold +68.9 ps, BC setup +409.1 ps, BC hold +3.2 ps (29 min, 6.7 GB on four threads) | `make pnr UNIT=mpim_vault_port` |

The four performance targets of `doc/interface.rst` were measured by the
top-level tests at full size (`make test-full` lines) on the RTL before the
retiming of the return buffer and the write acceptance, except where a row
says otherwise. The full-size lines have not been run on the RTL that
lands. LANES_ACTIVE counts one cycle per sector that enters the lanes.
Each missed target is in the known issues.

| Target | Figure | Limit | Test |
|---|---|---|---|
| Lanes active, 24 queued 16 KiB F32 adds, latency 100 to 250 | 89.5%, 81.5% and 84.2% over three random operand placements (1,536 sectors in windows of 1,716, 1,883 and 1,824 cycles; 77.8% to the last record for seed 1); the test carries no host traffic | at least 90% | `target_lanes` seeds 1, 3 and 4 |
| The same with 8 KiB aligned operands | 93.4% and 93.3% (1,536 sectors in 1,643 and 1,645 cycles) | at least 90% | `target_lanes` seeds 2 and 5 |
| Vault data-beat slots carrying data, 16 KiB copy stream | 88.6% (78.7% to the last record) | at least 85% | `target_copy` |
| Added latency of a host read with no hazard, idle and behind a held read | 3 cycles (2 + 0 + 1) at full size, on the RTL before the per-burst read hold; 3 at four ports | at most 4 | `host_latency_phases` |
| Added latency of idle host reads of 1, 2 and 8 beats at every 64-B offset of a sector, and with RREADY low until RVALID | 3 cycles at `intmove4` (vault latency 1 to 4 and 100 to 250); at `full4` with latency 20 to 80, 3 for 1 and 2 beats and up to 4 (mean 3.12) for 8 beats; not run at full size | at most 4 | `host_idle_latency` |
| Added latency of a host read with no hazard, behind eight reads that wait for a command | 3 cycles, at full size and at four ports | at most 4 | `host_waiting_reads` |
| Added latency of a host read with no hazard, under engine load | at full size, on the RTL before the per-burst read hold and the granule owners: up to 7 cycles, mean 3.53, 3 of 32 reads above 4 (`host_latency_phases`), up to 9 in `target_host_latency`; at four ports, where the load is heavier per port, up to 62, mean 9.12 (`host_latency_phases` on `intmove4`) | at most 4 | `host_latency_phases`, `target_host_latency` |
| Added latency of a host read with no hazard, behind reads of other IDs | 3 cycles at four ports; up to 7, mean 4.0, at full size on the RTL before the per-burst read hold | at most 4 | `host_latency_phases` |
| Added latency of a 1-beat host read beside a 4-beat burst of another ID that streams from its vault, with the data d = -2 to 14 cycles apart | the 1-beat read gains 3 3 13 11 10 9 8 7 7 7 3 3 3 3 3 3 3 (up to 8 at d 6 with a third read waiting), the burst gains up to 7 where the 1-beat read leaves first; the same at full size and at four ports in both builds | at most 4 | `host_return_interleave` |
| Added latency of short host reads beside streaming bursts of 1 to 64 beats at vault rates of one beat per 1 to 4 cycles | at four ports, 58 of 202 reads above 4 (worst 11) beside bursts of up to 4 beats, up to 23 beside 8 and 16 beats, up to 112 beside 64 beats and up to 117 beside two bursts; at full size up to 92 over the whole sweep and up to 162 beside two 64-beat bursts | at most 4 | `host_return_share` |
| Host share of a port's data beats, 64-B accesses over eight ports | 16.9% | at least 12.5% | `target_host_share` seed 1 |
| Host share of a port's data beats, 256-B accesses over eight ports | 19.7% | at least 12.5% | `target_host_share` seed 2 |
| Host share of a port's data beats, 64-B and 256-B accesses on two ports | 25.0% and 36.3%, on the RTL before this round's host changes | at least 12.5% | `target_host_share_ports` |
| Pass-through read bandwidth, 64-B and 256-B reads, latency 100 to 250 | 33.4 and 37.0 B per cycle | none specified | `passthrough` |
| W beat slots lost between due sectors, zero-latency copy stream | 3 on vault 18 | 0 | `wgap` |
| W beat slots lost between due sectors, zero-latency stream of 2 KiB copies at four ports | 32, on the RTL before the merge of the forwarding and host-port work | 0 | `wgap` on `full4` with `+WGAP_BYTES=2048` |
| Lanes active, lane commands whose bases clash on banks at every boundary | 92.0%, counted while LANES_ACTIVE counted every cycle in which a lane slice held a sector | none specified | `lane_clash` |
| Lanes active, E = D × D with both sources linked to one producer slot | 57.1% (256 of 1,536 source sectors read from the vault), counted as `lane_clash` was | none specified | `shared_source` |

Synthesis and timing at the slow corner, 1739 ps, unit by unit, as
described in `doc/synthesis.rst`. A unit built from parts takes the parts'
netlists and timing models.

| Unit | Cells | Worst slack (ps) | Worst path | Make target |
|---|---|---|---|---|
| `mpim_host_port` | 583,902 | -19.5 | vault AR ready through the reservation count into the return ring head (input to register), the only failing endpoint (total negative slack -19.5 ps); register to register +18.7, no failing path from an input to an output | `make synth-mpim_host_port` |
| `mpim_vault_port` (one of 32) | 16,515 | +319.4 | vault R ID to the host port's piece (input to output) | `make synth-mpim_vault_port` |
| `mpim_sequencer` | 164,651 | +143.7 | a vault port's record ready into the record loader, before the OR of the descriptor-open flag into `seq_regs_unchecked` | `make synth-mpim_sequencer` |
| `mpim_regs` | 38,304 | +506.1 | `seq_regs_unchecked` to PSLVERR (input to output) | `make synth-mpim_regs` |
| `mpim_fetch_walker` (one of 32) | 25,452 | +248.5 | entry run flag to the tag claim (input to output), with source B links | `make synth-mpim_fetch_walker` |
| `mpim_fetch` | 871,663 | +52.7 | a walker's key into the oldest-command tree, before the lane-link change and the split of the walker's read side | `make synth-mpim_fetch` |
| `mpim_opbuf_bank` (one of 32) | 64,609 | +131.4 | a B reader's beat mapping (lane read key) to a writeback read ready (input to output) | `make synth-mpim_opbuf_bank` |
| `mpim_opbuf` | 2,726,348 | -430.2 | lane result-write request through a bank to a lane read ready (input to output), before the conflict-free lane access | `make synth-mpim_opbuf` |
| `mpim_lanes_fma` (one of 32) | 44,220 | +334.8 | operand B into the first stage of the low-half datapath | `make synth-mpim_lanes_fma` |
| `mpim_lanes` | 2,008,539 | +104.6 | a slice's opcode into the ALU sum, before the conflict-free lane access | `make synth-mpim_lanes` |
| `mpim_writeback` | 1,129,987 | +153.5 | command table into a walker's open-write count, before the reads ahead of the release | `make synth-mpim_writeback` |

Rows marked "before" were run on the RTL before the named change and
have not been rerun on the landed RTL; `doc/synthesis.rst` gives the
integer-and-move units.

## Known issues

Each line is a missing feature, a failing test kept in the suite, a
missed target or a weakness found by reasoning or by a probe. The failing
tests are also listed in `dv/tests/known_issues.txt`.

- Forwarding is not complete. `doc/interface.rst` links source A and
  source B of a lane operation and a COPY source to an older command's
  whole-sector result in any bank, but the RTL links only when the
  producer's result lies in the reader's bank. Other sources wait until
  the producer is data-complete and read memory, which is correct but
  costs a vault round trip per dependent command. The link tests predict
  the links of the specification, so `cross_bank_link`, `forward_link`,
  `link_flush`, `reserve_links` and the round of `lane_link` whose
  producer lies in another bank fail on read counts or on a missing link
  (listed), while their images and records match. There is no registered
  link network between walkers and other banks, and the link cap does not
  count link uses (AR5), which matters only once links reach other banks.
  A link is answered two cycles after the walker decides, which relies on
  a queue entry not being reused within that window; the accept pipeline
  makes that impossible, but no assertion checks it.
- A linked source B congruent with source A modulo 8 KiB is issued to the
  lanes as a split sector (review row LB1), which costs one issue cycle
  per sector. A stream of such dependent operations therefore runs at
  half the lane rate. No target covers dependent streams.
- `reserve_links` builds the AR5 deadlock case as far as the ports allow
  (at most 30 of the 32 slots of bank 0 can be linked with the "only
  queued writer" rule). Every reader sector lies on another port than its
  producer's slot, so on this RTL none links and the line fails (listed);
  it does not yet exercise the cap on link uses per bank.
- `link_b_error` passes on this RTL, because a reader that waits for the
  faulting producer is cancelled before it reads, exactly like one that
  linked, so the test cannot tell a link from a wait. `reserve_links`
  requires only that some reader sector links and prints how many of the
  46 reader sectors whose producer slot lies in bank 0 were read, because
  the number of links the cap admits depends on which command is the
  oldest still allocating when each link is checked.
- The link cap refuses a link while a bank has only its reserve free, also
  for the oldest command still allocating, which the reserve would allow.
  The pipeline model finds no deadlock with this cap at a queue of three;
  larger sizes are not model-checked.
- The lanes target is missed with random operand placement. Since
  LANES_ACTIVE counts one cycle per sector entering the lanes, 24 queued
  16 KiB F32 adds at vault latency 100 to 250 keep the lanes active in
  89.5%, 81.5% and 84.2% of the window over three random operand
  placements (`target_lanes` seeds 1, 3 and 4, listed) and in 93.4% and
  93.3% with 8 KiB aligned operands (seeds 2 and 5). The earlier counter, which counted
  every cycle in which any lane slice held a sector, gave 95.4% and 94.3%
  on the same streams. The gaps have not been traced to their source.
- Thirty-two reads outstanding on every port at once, a corner case of the
  requirements, are reached at four ports but not at full size.
  `reset_traffic` sets ENGINE_READ_TAGS to 32, tops every port up with
  64-B host reads and counts at the assertion of reset. At full size 1 and
  19 of 32 ports (full, seeds 1 and 3) and 20 and 19 (intmove, seeds 2 and
  4) had 32 reads;
  the fewest had 26 engine reads and no host read. Why the host reads do
  not reach that port was not analysed.
- The host-latency target is missed under load and behind other IDs. The
  added latency is the sum of a request, a back-pressure and a response
  term (`doc/interface.rst`). At four ports (`host_latency_phases` on
  `intmove4`, whose engine load lasts until the last measured read
  returns) a 64-B host read with no hazard gains 3 cycles idle and behind
  a held read (2 from host AR to vault ARVALID), up to 7 behind reads of
  other IDs, and up to 62 under engine load, almost all of them cycles in
  which the port holds RREADY low while the vault presents RVALID. The
  loaded figures are the same read by read on the earlier return buffer.
  A return target that waits for its upper half gives way to a ready
  burst of another ID, so a read whose upper half is late leaves through
  the return RAM, 5 cycles after that half instead of 1 by cut-through,
  where a target that stayed cost the other IDs up to 25 cycles. At full
  size the same test gives 3 cycles idle and behind a held read, and up
  to 7 under load (mean 3.53) and behind other IDs (mean 4.0);
  `target_host_latency` gives up to 9 under load.
- A host read of another ID waits behind a burst that streams through
  the return target. A target that cuts through takes the low half of
  each granule in one cycle and launches the beat in the next, so it is
  never stalled and never gives way, while R is idle every second cycle.
  A 1-beat read whose data is complete in the return buffer therefore
  leaves only after the last beat of the burst and the pick, load and RAM
  read that follow. Beside a 4-beat burst it gains up to 13 cycles, and
  the burst gains 7 when the 1-beat read's data comes one cycle before its
  own (`host_return_interleave`, at full size and at four ports, listed).
  Beside longer bursts and at lower vault rates the figures grow with the
  burst, up to 112 at four ports and 162 at full size
  (`host_return_share`, listed). Two first beats that reach their ports
  0 to 2 cycles apart give the later read 7 or 8 with no streaming at
  all. When a short read's AR follows a long read's in the next cycle,
  its request term grows with the long read's piece count (3 behind 8
  beats, 5 behind 16, 17 behind 64), because the host port issues the
  long read's pieces first. A return target that takes another burst at
  every launch and gives way in every cycle it waits for data, with a
  first beat kept one cycle at its skid head while the target takes its
  own low half, met 4 cycles at every d of `host_return_interleave` on
  `intmove4` in a trial, where `host_return_share` still found reads of up
  to 40 cycles beside 64-beat bursts and up to 46 behind queued pieces, but its unit synthesis missed timing by 156 ps from the skid
  heads through the arrival select into the target, so it was not taken.
- The W-gap test fails at full size (`wgap`, 3 slots lost on vault 18)
  and at four ports with 2 KiB copies (`wgap` on `full4` with
  `+WGAP_BYTES=2048`, 32 slots lost on the RTL before the merge of this
  round's work), which give every port two sectors per command as 16 KiB
  copies do at full size. A trace of the four-port run puts every late
  burst behind the buffer reads of its own sector. The writeback starts
  reading a sector 7 to 40 cycles after the sector's last R beat, the
  eight reads are granted 10 to 16 cycles later, and the AW waits for all
  of them, so WVALID rose 20 to 34 cycles after the burst was due against
  16 allowed. The release reached the writeback 11 cycles after the last
  R beat of every command, so these slots are lost in the data path and
  not in the release path. Which path loses the full-size slots was not
  traced. With 16 KiB copies at four ports no slot is lost. A release
  frontier two cycles shorter brought the release to the writeback 9
  cycles after the last R beat, but the four-port line then lost 65
  slots, all still behind the sector's own reads, so it was not kept.
  Decoding the release pointer in the writeback without a register missed
  timing (-264.9 ps in a four-port synthesis) and was withdrawn.
- The host port misses timing by 19.5 ps (`make synth-mpim_host_port`,
  583,902 cells, total negative slack -19.5 ps) on one path, from a vault
  port's AR ready through the count of granules reserved into the return
  ring head. The links of the read issue order are now an and-or of
  one-hot matches, and reserved granules are marked busy one cycle after
  the head moves, which took away the failing paths of the earlier run
  (-86.1 ps into the order's wait bits) and of a run with the order change
  alone (-128.8 ps into the busy bits). The equivalence of the new order
  module with the old one rests on a one-step proof at 8, 32 and 128
  entries under the invariant that an ID has one tail among the valid
  entries, and on that invariant, proved by induction at 8, 32 and 128
  entries (at 128 in 32 groups of entry pairs, each pair's rule being
  inductive on its own). The proof harness is not in the repository,
  and no bound checker asserts that rule in simulation. Runs of nearly
  identical RTL have differed by up to about 100,000 ps of total negative slack,
  because the synthesis step assumes that inputs arrive at time zero, so
  a figure of the synthesis table holds for the RTL it was run on.
- No full-size line has been run on the RTL that lands, so the full-size
  figures of the targets and of the host tests come from the RTL before
  the retiming of the return buffer and the write acceptance, and the new
  full-tier lines (`host_burst_cut_through`, `host_return_reverse`,
  `host_return_wrap`, `host_idle_latency` and `descorder_host` at full
  size) have never run. A return target that picks a waiting burst loads
  that granule's fill in the next cycle, in which it neither reads the RAM
  nor gives way, so a first beat arriving in exactly that cycle loses its
  cut-through. The latency tests show no change, but no test aims at that
  cycle.
- Synthesis is incomplete. The whole operand buffer, the lanes, the
  fetch, the writeback and the sequencer have not been synthesized on the
  RTL that lands (`make synth-mpim_opbuf`, `make synth-mpim_lanes`,
  `make synth-mpim_fetch`, `make synth-mpim_writeback`,
  `make synth-mpim_sequencer`, the last run before one OR gate on an
  output), so their rows in the table come from
  earlier RTL, and whether the -430.2 ps path of the whole buffer is gone
  is not measured. One bank meets timing with 131.4 ps to spare and one
  fetch walker with 248.5 ps. The lanes' issue check is deeper since
  source B links (checks for the current and the next cycle) and has not
  been timed. The block runs (`make synth-mpim_full`,
  `make synth-mpim_intmove`) have not run to the end.
- In the four-port builds a command meets its own bank every four sectors,
  so the lanes' issue stage inserts a bubble about every fourth sector.
  This does not happen at full size.
- Only one unit has been laid out. `make pnr UNIT=mpim_vault_port` passes
  every check on the RTL that lands under the present `syn/mpim.sdc`
  (`doc/layout.rst`). The SDC's partner latencies are set for BC, so at WC
  the minimum output delay credits a partner latency of 132 ps where the
  vault port's own tree has 157 to 184 ps (rising edge), and output hold at WC is
  checked against a partner clock earlier than a balanced tree would give.
  `mpim_regs` stopped at pin placement at the default utilization and was
  not run again at the lower one now in `syn/config.mk`, a run of
  `mpim_lanes_fma` was stopped in detailed routing, and every other unit
  and the reduced-size runs have not been laid out. The gate-level check
  (`make pnr-gate`) was started and stopped during the synthesis of its
  netlist, so it has not run.
- The engine-level proofs are undecided (`make formal-engine`, outside
  CI): `abc bmc3` found no complete four-sector COPY in 52 steps, and the
  safety task reached step 15 without a violation, short of one complete
  command, so the exactly-once, first-bad-sector and progress properties
  of the assembled engine are checked in simulation only
  (`mpim_engine_checker`, `mpim_invariants_checker`). The harness covers
  COPY and FILL behind a lane stand-in.
- The slot flush of a stopped command waits until none of its writeback
  reads waits for a grant. This is argued, not proved: the sequencer's
  formal harness ties the writeback's busy mask to zero.
- An APB write to CONTROL with HALT_CLEAR set, to CTX_ENABLE or to the
  region table is held with PREADY low until every descriptor accepted
  before it has passed the accept-time checks, and the host port takes no
  descriptor meanwhile. Behind held host write pieces the hold lasted up
  to 407 cycles in `accept_halt_clear`. The bound of eight wait states
  that `doc/interface.rst` gives when no host write is ahead comes from
  reading the RTL and is not measured by a test.
- A waiting host write with more than four pieces that must wait, counted
  over all waiting writes, holds the writes and descriptors behind it
  until a held piece issues. Later host accesses compare against the whole
  range of a waiting write. `host_hold_pieces` does not reach the bound of
  four on purpose.
- `mpim_top.sv` (642 lines, most of them declarations and port lists) and
  `mpim_host_rbuf.sv` (766 lines) are past the 600-line guide.
- CI misses its time aims. Pinned to two cores (`taskset -c 0,1`) on the
  RTL before this round's merge, `.ci/run` passed in 10,370 s with 10,535 s
  of processor time, so even with both cores busy throughout it needs
  about 88 minutes against the one-hour aim. The tests (5,126 s of
  processor time, most of it the four-port coverage builds at -O0) and the
  mutants (3,827 s, whose baseline is built without a precompiled header)
  are the long poles. Elab now reads the modules instanced once per port
  once per parameter set (full-size block 54 to 84 s of user time, from
  307 s), and the mutant rows of unit testbenches build with the compiler
  cache (6 to 48 s, from 255 to 300 s). On six cores shared with a
  synthesis run the run of the landed RTL took 43 minutes.
- Elab did not flag a variable left undriven by a deleted `assign` in a
  probe of the new elab script. Whether the earlier flow flagged it was
  not checked.
- CI leaves the full-size simulations, the target measurements among
  them, to `make test-full`, and checks the shipped sizes by lint and elab
  only. The `intmove` full-size lines were not rerun on this RTL.
- The link tests never give a slot more than six links, and
  `link_stale_producer` cannot see at the ports whether the older writer's
  slot was still held when the reader arrived.
- The engine load of `host_write_share` varies with the random stream
  (780 to 2,400 engine beats per port over the seeds tried), because the
  pacing of its copy stream counts queued host writes as possible
  descriptors.
- M21 is waived because the specification gives only the one-eighth
  floor of the host share; a saturated port with 64-B host writes, where
  a test might tell it apart, has not been measured for either design.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | the RTL, `mpim_full.f` and `mpim_intmove.f` |
| `dv/tb`, `dv/tests` | top-level testbench and test list |
| `dv/model` | C reference model called over DPI |
| `dv/unit` | unit testbenches |
| `dv/sva` | bound assertion checkers |
| `dv/murphi` | Murphi models |
| `dv/formal` | SymbiYosys harnesses |
| `dv/gate` | reset testbench of the gate-level netlist |
| `dv/mutants` | mutant table and scripts |
| `dv/models` | simulation model of the RAM macro |
| `syn/` | elaboration, synthesis, timing and layout scripts, the layout config and the SDC |
| `doc/` | specification and design documents |
| `include/` | register header |
