Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and worked only from the requirements and the plan. A second
review of the same plan added cases R1 to R6. Each finding below is a case
that failed on the plan as it stood, with the fix now in the design or the
reason it has none, and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - FADD D = A + B, then FADD E = D + C. E reads the linked slot while it still holds A, because results are written in place. A COPY of D behind the FADD does the same.
     - high
     - A slot has a RESULT_READY state set by the last result beat. Linked readers and the writeback wait for it.
     - ``dependent_chains`` (lane op to lane op, lane op to COPY, COPY to lane op), with source A of COPY and lane operations linked and source B waiting. The slot table checker asserts that a result slot's source stays held.
   * - DR2
     - FILL of 128 B at D, then COPY of 256 B from D. A link to the FILL slot copies the pattern over bytes 128 to 255.
     - high
     - A partial last sector is never forwarded. The reader waits for the producer to be data-complete and reads memory.
     - ``partial_producer`` passes.
   * - DR3
     - A producer retires, its queue entry is reused, and a stale mask bit links a reader to the new command.
     - high
     - A command's mask column is cleared when it becomes data-complete (amended by R1).
     - ``stale_column`` and ``make test-sequencer`` (entry reuse) pass.
   * - DR4
     - X writes D, Z links to X, X completes, a host write W to D completes, then Y copies D and links to X's old slot.
     - high
     - A command is forwardable only until it is data-complete.
     - ``forward_after_complete`` passes.
   * - DR5
     - Links of younger commands hold every slot of a bank that the oldest command needs, and the engine deadlocks.
     - high
     - Each bank keeps a reserve of six slots that only the oldest command still allocating may take (amended by R4).
     - ``starved_oldest`` passes. The formal progress proof covers the sequencer only.
   * - DR6
     - Ring full, a fault pending behind a finished command and a host access held on a younger command: the hold, the fault, retirement and the ring-service reads wait on each other.
     - high
     - Data-completion is separate from posting records. Faults are taken when older commands are data-complete. Nothing that the hazard filter waits for depends on the ring.
     - ``ring_fault_hold`` passes.
   * - DR7
     - A long ADD, an UNSUPPORTED FADD, then a COPY. The frontier skipped the FADD, so the COPY wrote although its record says CANCELLED.
     - high
     - Every command accepted after a faulting command is cancelled at once and never writes, and the frontier stops at any running command whose reads are not all good (amended by R2).
     - ``accept_fault_writer`` (each accept-time fault between a long command and a younger writer) passes, and the bounded proof ``release`` of ``make formal``.
   * - DR8
     - The same arrival order gave a CANCELLED record or a completed FILL depending on vault latency.
     - high
     - Every command accepted after a faulting command, up to the APB write that clears HALTED, is cancelled.
     - ``fault_latency_seeds`` (identical records and image over latency seeds) passes.
   * - DR9
     - One held host access froze all later host traffic, and read data returned in arrival order across IDs.
     - high
     - Hold table that later accesses pass, and responses in order per AXI ID with cut-through for the oldest of an ID.
     - ``target_host_latency`` runs and misses the target (30 added cycles against 4), a known issue. ``same_sector_writes`` and ``random_overlap`` check that reads pass a held read.
   * - DR10
     - Records in the ring port's in-order write stream waited a whole write round trip each, and the lanes fell to about 40%.
     - high
     - Records have their own queue in each vault port, and a queue entry is freed when its record is issued.
     - ``target_copy`` with the ring on a data port runs and misses the copy target (78.6%), a known issue.
   * - DR11
     - With A, B and the destination 8 KiB aligned, fill beats found their sub-bank busy and stalled RREADY.
     - medium
     - Fills first in each bank's arbiter and an R skid buffer per port.
     - Superseded by AR1. ``aligned_8k`` passes.
   * - DR12
     - Counting lane activity from the first vault beat leaves under 90% even for ideal hardware, and 32 engine tags overcommit each port's data bus at start-up.
     - medium
     - The window runs from the first operand beat into the lanes to the last result beat out, and the engine holds at most 15 read tags per port (amended by R6).
     - ``target_lanes`` runs and misses the lane target (79.8%), a known issue. The tag limit is checked by the vault model in every test.
   * - DR13
     - One grant in eight gives 64-B host writes only 3.4% of W beats against 8-beat engine bursts.
     - medium
     - A beat-based deficit counter per port and reserved host read tags (amended by R6).
     - ``target_host_share``: 16.8% with 256-B host accesses, 6.9% with 64-B (missed, a known issue).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - C1 copies X to D, C2 links D0 from C1, C3 fills D0 and completes before C1, so C3's column is cleared and a later copy of D0 links to C1's stale result.
     - high
     - A reader links only to the youngest older writer of the sector as found at accept. If that writer is data-complete, the reader waits for nothing and reads memory.
     - ``stale_column`` passes. The link part is not built.
   * - R2
     - After a fault and HALT_CLEAR, a new command K could link to a cancelled command's slot, be released early from a host hold, and wait for ring room because the frontier sat on the faulted entry.
     - high
     - Faulted and cancelled commands never run, are never linked to, and release no host hold of a command accepted after the clear. The frontier skips commands that do not run, so only records wait for the ring.
     - ``vault_errors`` and the sequencer testbench pass. The link part is not built.
   * - R3
     - C1 copies X to D, a host write H to D is held, C2 copies D to E and links to C1's result, so E misses H's data.
     - high
     - A link is refused when a host write to the sector was accepted between the producer and the reader. The reader then waits for H's response and reads memory.
     - ``host_write_between`` passes by the waiting rule.
   * - R4
     - Younger commands' links fill a bank's reserve and the oldest command needs two more slots there than remain.
     - high
     - Links count against a cap of SlotsPerBank minus SlotReserve slots held for commands other than the oldest allocating one. Past the cap a reader waits for the producer instead of linking.
     - Not run (forwarding is not built, so no link holds a slot).
   * - R5
     - Host reads of one ID behind a held read fill the vault port's R skid buffer, RREADY falls, and the engine data that the held read waits for is stuck behind it.
     - high
     - The host port reserves return-buffer space for every piece when it accepts a read, so a vault port's host data is always taken.
     - ``same_sector_writes`` and ``random_overlap`` (held reads) pass.
   * - R6
     - Twenty engine tags leave the host 9.4% of a port's beats at 256 cycles of latency, and a deficit counter that counts only W beats guarantees 6.7% on a copy stream.
     - medium
     - The engine holds at most 15 read tags per port, and the deficit counter counts engine read and write beats.
     - ``target_host_share`` (see DR13).

Buffer network, walker and tag-limit amendment
----------------------------------------------

A code review of the first landed RTL found the faults CR1 to CR8. The
plan was amended (per-bank buffer ports, pipelined walkers, an APB
register for the engine's read-tag limit) and the amendment was reviewed
by one reviewer with the requirements and the plan, who found AR1 to AR4.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR1
     - Each of the 48 buffer readers chose among 128 sub-banks and every sub-bank kept arbiters for 56 requesters. Synthesis ran out of 24 GB, so the block could not be built.
     - high
     - One port per kind per bank (fill, result write, lane A, lane B, writeback read) and at most one access per sub-bank per cycle. A reader chooses among 32 bank outputs.
     - ``make test-opbuf`` and ``make lint`` on the full build. One bank synthesized: 38,248 cells, +4.0 ps (``make synth-mpim_opbuf_bank``).
   * - CR2
     - The writeback walker handled one sector at a time, so a port wrote at best one sector every nine cycles, below the copy target.
     - high
     - A four-sector window per port with lookups ahead and reads back to back. A W burst starts once its eight reads are granted.
     - ``wgap`` loses one W beat slot on one port and ``target_copy`` misses its target, both known issues.
   * - CR3
     - The fetch and writeback walkers spent seek cycles on every queue entry, including entries without a sector on their port.
     - medium
     - Per-entry work masks and a priority pick of the oldest entry with work, registered one cycle ahead.
     - ``stream`` and ``copy`` pass. No test counts the cycles spent on entries without work.
   * - CR4
     - Every walker selected a whole command-table entry of about 209 bits, 66 copies in all, and the writeback kept 16 W beats per port.
     - medium
     - Fields decoded once per entry and only those a walker uses selected. The W buffer holds 12 beats.
     - Fields are selected per walker. The writeback fell from 1,076,989 to 918,435 cells (``make synth-mpim_writeback``), but the fetch did not shrink (a known issue). The W buffer holds 12 beats.
   * - CR5
     - A fetch walker withdrew its allocation request without a handshake when its command was cancelled.
     - high
     - The request is held until accepted, and a slot granted to a cancelled command is freed by the flush.
     - Fetch checker assertion (valid until ready, stable payload) in every top-level test.
   * - CR6
     - With the engine held to 15 tags per port and 32 host return slots in all, no traffic could put 32 reads outstanding on every port, so the reset corner case was not tested.
     - medium
     - ENGINE_READ_TAGS (1 to 32, reset value 15). Host reads use the tags that the engine does not hold, at most 32 outstanding per port.
     - ``reset_traffic`` reaches 32 reads on every port at four ports. At full size it is unreachable and listed. ``lower_read_tags`` passes.
   * - CR7
     - Timing missed by 125 ps in the fetch, 152 ps in the host return path, 36 ps in the lookup network and 389 ps on the host AW handshake.
     - medium
     - Head-derived decisions registered in the fetch, return RAM write registered, lane lookups always ready, a register slice on host AW pieces.
     - Sequencer +144.5 ps, writeback +158.3 ps, vault port +371.2 ps, buffer bank +4.0 ps and fetch walker +253.5 ps (``make synth-<unit>``). The host port and the whole fetch have no figure yet, so those fixes are not confirmed.
   * - CR8
     - A slot of a command cancelled or faulted in flight was never freed, and repeated read errors exhausted the buffer.
     - high
     - Flush by command from the sequencer once the fetch reports nothing pending and the lanes have passed the entry.
     - ``read_error_repeat``, ``cancel_read_error`` and ``vault_errors`` pass, and the four-port ``vault_errors`` no longer hangs.
   * - AR1
     - On a 16 KiB F32 add stream, fills won their sub-bank against lane reads, and a lane reader that lost a cycle could only catch up while the lanes stalled, which kept the lanes under about 89%.
     - high
     - Lane reads and result writes outrank fills, with a four-beat fill buffer per bank and RREADY lowered only when the engine skid buffer is full.
     - ``target_lanes`` misses the target (79.8%, 81.2% aligned), a known issue. ``make test-opbuf`` checks the congruent stream for refused accesses.
   * - AR2
     - A pipelined walker linked to a slot that the producer's last writeback beat freed in the same cycle.
     - high
     - A link takes its use in the slot table in the same cycle as its check. Forwarding is not built, so no link is ever made.
     - not run (forwarding is not built)
   * - AR3
     - A return buffer in one RAM could not absorb 32 vault beats per cycle and added two cycles to a no-hazard read.
     - high
     - Amendment withdrawn. The return buffer stays, its size is a parameter, and the specification gives the pass-through bandwidth that it allows.
     - The specification gives the bound. ``passthrough`` measured 10.3 bytes per cycle for 64-B reads and 28.4 for 256-B reads at latency 100 to 250.
   * - AR4
     - A 256 B FILL had no port left to write its pattern.
     - medium
     - The fill port takes FILL pattern beats when no read data waits.
     - ``fill`` and ``fill_under_copy`` pass.

Interface amendment
-------------------

The signals between units that carry source waits, host waits, the slot
flush and the lanes' progress were reviewed by one reviewer who worked
from the requirements, the plan and the amendment only. AM1 to AM7 are the
cases found. F1 was found by the bounded proof of the sequencer.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AM1
     - A flush frees a slot while beats of the cancelled command's read still sit in the bank's fill buffer. The slot goes to a new command and the stale beats complete its fill.
     - high
     - The flush drops buffered fill beats of the flushed slots in the same cycle.
     - ``make test-opbuf`` (flushes that hit buffered fills, 9 to 52 per seed).
   * - AM2
     - A host read of D accepted in the same cycle as the descriptor that writes D is checked before the command is visible, passes, and returns old data.
     - high
     - The host port keeps the ranges of every descriptor from its handoff, so a command not yet visible is still an earlier command.
     - ``write_before_fetch``, ``same_sector_writes`` and ``random_overlap`` pass.
   * - AM3
     - A FILL of D and a COPY from D handed over in consecutive cycles. The COPY's wait row is computed before the FILL is visible and misses it.
     - high
     - The last accept stage compares against the table and against the command one stage ahead.
     - ``make test-sequencer`` checks ``seq_src_wait`` against its own range model in every cycle.
   * - AM4
     - A wait bit set from a stale data-complete state, or a host wait recorded after its host write completed, never falls and hangs the frontier.
     - high
     - Both waits are levels. A mask bit is masked with the current data-complete state, and a host wait is the OR of the host accesses that are still pending.
     - ``make test-sequencer``, and the host port checker.
   * - AM5
     - A lanes pointer given as a distance from the head makes a cancelled entry look passed after the head moves, and its slots are flushed under a result write.
     - high
     - ``lanes_seq_done_ptr`` is an absolute queue pointer.
     - Sequencer checker assertion (flush only after the lanes pointer has passed the entry).
   * - AM6
     - ENGINE_READ_TAGS written with 0 stops every engine read, and a value above 32 reaches host IDs.
     - low
     - Writes of 0 or above 32 get PSLVERR and change nothing.
     - ``apb_regs`` passes.
   * - AM7
     - A CONTEXT_DISABLED command never gets a flush, so as first written it was never data-complete.
     - low
     - Only entries accepted with ``run`` set and whose ``run`` later falls owe a flush.
     - ``ctx_disabled`` top-level test.
   * - F1
     - Descriptor 0 faults at accept, descriptor 1 is handed over, and HALT_CLEAR takes effect while descriptor 1 is still in the accept pipeline. Descriptor 1 ran instead of being cancelled.
     - high
     - A clear that takes effect while a descriptor is in the accept pipeline cancels it.
     - ``make formal`` task ``fault`` passes at depth 18.

Target, timing and forwarding amendment
---------------------------------------

The first measurement of the targets, the first whole-unit syntheses and
the first forwarding design gave the cases below. The changes were
reviewed against the requirements and the plan in the same way as the
amendments above.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TA1
     - The lane-target test ended its window at the last completion record, which follows the last command's write responses by up to 250 cycles, although the specification ends it at the last result beat out of the lanes.
     - medium
     - The test ends the window at the last W beat of an engine sector write, which bounds the last result beat at the ports, and prints the figure to the last record as well.
     - ``target_lanes`` seeds 1 and 2.
   * - TA2
     - The copy target's window "to the last write beat" was read as running to the last completion record, whose write-response wait is a fixed tail of each stream.
     - low
     - The specification ends the window at the last beat of a sector write. The figure to the last record is printed beside it.
     - ``target_copy``.
   * - TA3
     - 64-B host accesses spread over many ports cannot reach one eighth of every port, because the host port moves 64 B per cycle each way and 32 return slots of 64-B pieces cover about 2 KiB in flight. The spread case measures the host side, not the vault port's share.
     - low
     - None for the spread case, which stays listed. Host traffic aimed at two ports measures the share that the vault port's arbitration keeps.
     - ``target_host_share`` (listed), ``target_host_share_ports``.
   * - TA4
     - A zero-latency copy stream lost one W beat slot when a read of the next sector lost its sub-bank to a fill while the 12-beat W buffer was draining.
     - medium
     - The W buffer holds two sectors (16 beats).
     - ``wgap`` passed with this change alone and fails on the merged RTL, where it is listed.
   * - TA5
     - A host write waiting on a command's destination held every later host write and descriptor until it was released.
     - medium
     - A waiting write of at most 256 B moves with its data to one of two hold entries, and later accesses pass it. A longer write, or a third waiting write, still blocks.
     - ``host_wait_disjoint``.
   * - TA6
     - The fma operand path from the lane operation queue through the scalar type select failed timing by 4.3 ps in ``make synth-mpim_lanes``.
     - low
     - The scalar enters the queue already repeated to 64 bits.
     - ``make synth-mpim_lanes``.
   * - TA7
     - The host return buffer's ready to each vault port came from the 32-way bank arbitration of the arriving beat, an input-to-output path 401 ps over its budget in ``make synth-mpim_host_port``.
     - high
     - See the Host port section of the microarchitecture document.
     - ``make synth-mpim_host_port``.
   * - TA8
     - Under engine load a 64-B host read with no hazard gained up to 30 cycles. A host burst that has started holds host R until its last vault beat arrives, and the vault returns beats of different IDs interleaved, so a read behind it waits.
     - medium
     - A burst whose first beat arrives while the return target is idle takes it and cuts through. Reads behind a started burst still wait, because host R bursts are not interleaved.
     - ``target_host_latency``, ``host_latency_phases`` (both listed).
   * - TA9
     - A forwarded lane operand would be read from the producer's slot with the B sub-bank mapping, or overwritten by the reader's own result when it is source A.
     - high
     - Source A of a lane operation is linked with a result slot of its own in the same bank, and the lanes read the producer's slot with the A mapping. Source B is not linked and waits for the producer to be data-complete.
     - ``link_held_producer``, ``forward_hold``, ``forward_link``, ``make test-opbuf`` (result link cases).
   * - TA10
     - A flushed producer would free a slot that a younger reader still links, and the slot could be reallocated under the reader's map entry.
     - high
     - Owner uses and link uses are kept apart. A flushed owner takes only its own use from a linked slot, which is freed when its last link use ends.
     - ``make test-opbuf`` (producer flush with a live link), slot-table checker.

Producer, buffer timing and waiting-write amendment
---------------------------------------------------

The pipeline model brought to the landed link rules, the sequencer
testbench brought to the producer records, the whole-buffer synthesis and
the second look at the W-gap test gave the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TB1
     - A source took as its producer the only overlapping older command that was not data-complete. When a younger writer of the same sector had already completed, a COPY linked to the older result and copied stale data (pipeline model, scripted run of four commands).
     - high
     - The producer is the only running writer among the queued entries, data-complete or not, and no other pending entry may meet the source. Stopped entries that are data-complete wrote nothing and do not count.
     - Sequencer testbench (producer records and source waits), sequencer checker (a recorded producer is the only queued running writer), ``make model`` with ``Script = 1``.
   * - TB2
     - After ENGINE_READ_TAGS was lowered from 32 to 4, a read whose tag had been taken before the write waited for a slot and was presented about 200 cycles later with 14 engine reads out.
     - medium
     - A read is presented on AR for the first time only while fewer reads than the limit are out at the port. A read already presented stays.
     - ``lower_read_tags``.
   * - TB3
     - The opcode decode of every entry fed the 32 fetch walkers' work masks straight from the command table (-168.3 ps in ``make synth-mpim_fetch``).
     - medium
     - The entry class and the work masks are registered, in step with the registered visibility. The walker keeps only the producer fields that it uses.
     - ``make synth-mpim_fetch``, fetch checker (registered decode equals the current decode of a visible entry).
   * - TB4
     - In one bank a lane read grant waited for the grant of the higher-priority lane ports (-84.7 ps in ``make synth-mpim_opbuf_bank``).
     - medium
     - A lane read gives way to every sub-bank that a higher-priority lane request of the bank names, picked or not.
     - ``make synth-mpim_opbuf_bank``, ``make test-opbuf``.
   * - TB5
     - In the whole buffer the writeback read ready waits for the lane requests of the target bank, each lane request is decoded in all 32 banks, and the ready is collected from all of them (-491.4 ps input to output in ``make synth-mpim_opbuf``).
     - high
     - See LA3.
     - ``make synth-mpim_opbuf`` (listed).
   * - TB6
     - A waiting host write longer than 256 B, or a third waiting write, stayed in the write issue stage and held later writes and descriptors.
     - medium
     - A waiting write is walked piece by piece. Pieces without a hazard issue, and pieces with one move with their data to four hold entries.
     - ``host_hold_pieces``.
   * - TB7
     - The W-gap test lost W beat slots on the merged RTL. The release of the next command reached the writeback about 12 cycles after its sectors were due, and its buffer reads started only after the release, which with reads that lose their sub-banks to fills exceeds the test's allowance.
     - medium
     - See LA4.
     - ``wgap`` (listed).
   * - TB8
     - CI ran the full-size testbench builds and rebuilt every mutant copy from scratch, and took 6,788 s on eight cores, close to the two-hour limit that applies on two cores.
     - high
     - The full-size lines run in ``make test-full``, each unit testbench runs one seed in CI, lint and elab run in parallel on six or more cores, and mutant copies keep their mutated modules as separate classes so that the compiler cache serves the rest.
     - ``.ci/run``.

Lane link, writeback order and read-error amendment
---------------------------------------------------

The links of lane sources, the writeback's look-ahead at full size, the
timing runs of the whole buffer and the lanes, and the new link tests gave
the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LA1
     - Lane operations never linked, so a chain of dependent lane operations waited for each producer to be data-complete and read memory.
     - medium
     - Source A of a lane operation links like a COPY source. The link and a fresh result slot in the same bank are granted together in one cycle, under the link cap, so the result slot never takes the reserve. The lanes read A from the producer's slot once it is RESULT_READY and write the result into the fresh slot, and the slot table gives the producer's use back one cycle after the result is written, or through the flush of the reader. Source B is not linked: the lanes end a B use with a release that names only the slot, so after a flush of a cancelled reader the slot table could not tell whether that use was already given back.
     - ``forward_link`` (lane reader round), ``lane_link`` (source A rounds), buffer testbench (result links), ``make model`` (scripts 2 to 4). Source B links are listed as missing.
   * - LA2
     - The model of lane links showed that a link must be refused when the lanes end the last use of the slot in the same cycle, that the lanes must wait for RESULT_READY on a linked source, and that a fresh slot requested after the link deadlocks without a cap.
     - high
     - Every release event of the slot, the slot table's own included, refuses a link in that cycle. A linked source is read only when the lookup reports it ready. The fresh slot is taken in the link's own cycle.
     - ``make model-pipe-scripts`` (each changed rule fails, the built rules pass).
   * - LA3
     - In the whole buffer the writeback read ready waited for the lane requests of the bank (-491.4 ps, TB5).
     - high
     - The writeback reservation made one cycle ahead also registers the sub-bank its read will name, and that sub-bank belongs to the writeback in the next cycle. Lane ports and the fill give way to it, so the writeback ready needs no lane input. The lane readies still fail (listed).
     - ``make test-opbuf`` (reservation model), bank checker, ``make synth-mpim_opbuf``.
   * - LA4
     - The writeback read a sector only after its command's release, which reached it about 12 cycles after the sector was due, and the W-gap test lost 45 beat slots at full size.
     - medium
     - Buffer reads run ahead of the release and only the AW waits for it. A slot use is given back only by a released command, with a second read of the last beat for a sector read earlier. Because a read request is held until granted, the sequencer holds the slot flush of a stopped entry until none of its writeback reads waits, which is a change to the drain order.
     - ``wgap`` (2 slots lost at full size, listed), writeback checker.
   * - LA5
     - The lanes' done pointer was computed from the sequencer's head in the cycle it moved (-66.8 ps in ``make synth-mpim_lanes``).
     - medium
     - The head is taken one cycle late. The pointer can only fall behind, which delays a drain by a cycle.
     - ``make synth-mpim_lanes``, lanes checker.
   * - LA6
     - With read errors on source A sector 5 and source B sector 1 of one add, the reference model named A and the RTL named B. "The lowest failing sector offset, A before B" did not say which order decides.
     - low
     - The record names the failing sector of lowest offset in its operand, and source A when both fail at the same offset. The model follows.
     - ``read_error_order``.

Forwarding, lane access, return buffer and latency amendment
------------------------------------------------------------

A review of the landed RTL found links limited to the reader's own bank
and to source A, a lane-to-buffer handshake that crossed all 32 banks in
one cycle (-430.2 ps in ``make synth-mpim_opbuf``), 64-B host reads that
each took a 256-B return slot, and a host-latency figure measured from the
vault's first beat. The plan was amended (links to any bank for A and B,
lanes that place their own buffer accesses, a return buffer in 64-B
granules, the latency counted as what the block adds), and the amendment
went to one reviewer with the requirements and the plan, who found AR5 to
AR9. Two choices of the built return buffer are not in the plan and have
not had that review: read bursts of different IDs interleave on the host R
channel, and reads of one ID are issued in arrival order.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR5
     - Sixteen 33-sector COPYs fill bank 0, reserve included. A one-sector COPY R, now the oldest command still allocating, waits for a bank-0 slot while nine younger COPYs on ports 1 to 16 link into every bank-0 slot. R never gets a slot, the frontier stops at R and the engine hangs.
     - high (deadlock)
     - The cap on slots held for commands younger than the oldest one still allocating counts link uses and is enforced by the bank that holds the slot, whichever walker asks. Links across banks are not built yet, so today no walker can link into another port's bank.
     - ``reserve_links`` (fails at full size, listed, because without cross-bank links no reader links, so it does not yet reach the case). The pipeline model takes the check and the cap in the bank that holds the slot, and its script 6 is this case at two slots per bank (``make model-pipe-scripts``: with the cap tested in the walker's bank the engine is stuck).
   * - AR6
     - A 16 KiB host read needs 256 granules, and reserving the whole read at accept never succeeds with fewer, so the host AR channel hangs. At eight ports the 64-B budget had no margin.
     - high (hang)
     - Granules are taken per sector piece, in arrival order, when the piece is issued, and the default is 256 granules. The AR is shown to the vault only once the piece holds its granules. Read bursts of different IDs interleave on the host R channel, because a burst waiting for granules could otherwise wait behind one waiting for the channel.
     - ``host_long_read``, ``target_host_share`` seeds 1 and 2, ``target_host_share_ports`` with 256-B reads (also at four ports), ``reset_traffic`` (32 reads on every port). The host port checker compares every host R beat with the vault beats written to its granule, and each burst's granules with the order in which the burst took them.
   * - AR7
     - Registered lane grants: ADD C1 with A on port 0, then ADD C2 with A on port 26. Slice 0's C2 sector 0 and slice 6's C1 sector 58 meet on bank 26. The refusal reaches slice 0 after it has issued sectors 1 and 2, so a replay reorders operands.
     - high
     - No grants for lane accesses. The lanes' issue stage checks the next sector's A, B and result banks against the sectors issued in the last 21 cycles and inserts a bubble on a clash, so a bank never refuses a lane access. Lane requests are registered on their way to the banks, and lane accesses come first in a sub-bank, then fills, then writeback reads.
     - Lanes checker (no two lane requests of a cycle name one sub-bank) and bank checker, ``make test-opbuf`` (congruent stream without a clash), ``lane_clash`` (bases that clash at every command boundary), ``target_lanes`` seeds 1 and 2.
   * - AR8
     - Under full load the block holds RREADY low for three cycles on an engine beat ahead of a host beat. The earlier definition counted only cycles in which a beat of the host read itself waited, so the block's own back-pressure was booked as vault latency.
     - medium
     - The added latency is the host AR handshake to vault ARVALID, plus every cycle in which the port holds RREADY low while the vault presents RVALID before the last beat the host beat needs is presented, plus the cycles from that beat's first RVALID to host RVALID. Reads behind a descriptor still in the write path wait only when they meet its destination.
     - ``host_latency_phases``, ``target_host_latency`` and ``first_read_latency``, which print each term for every read. The target is still missed under load (known issues).
   * - AR9
     - FADD D = X + Y, then FMUL E = D × D. Both sources of every E sector link to one slot, so beat k of A and of B is the same word of one single-port sub-bank, and no beat-to-sub-bank mapping separates them.
     - medium
     - When A and B name the same slot, the sector has no B reads. Each beat is read once through the A read and feeds both operands.
     - Lanes checker (a sector with one slot makes no B read), ``shared_source`` (listed until source B links are built, because the case does not arise before that).

Source B links
--------------

Building source B links in the reader's bank showed one case that the
plan's lane timing does not serve. The fix below has not been through a
review of its own.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LB1
     - FMUL F = G × C, where C is linked, G is read from the vault and G and C are congruent modulo 8 KiB. Sector i of G and of C lies in one bank, and C's result slot has the A beat mapping, so the A read and the B read of beat k name sub-bank k mod 4 of that bank in the same cycle. The lane timing is fixed after issue, and no bubble separates two reads of one sector.
     - high
     - A B read of a slot without the B mapping is crossed (RAM access in sub-bank k mod 4, output register of (k + 2) mod 4), and the issue check keeps both free. A crossed B in the bank of A is issued as a split sector, its B reads one cycle before its A reads, and the slices hold B for that cycle. The sector costs one issue cycle.
     - ``lane_link`` (G × C and FMA on two linked producers, operands congruent at four ports), ``random_chain``, lanes checker (no two lane requests of a cycle on one sub-bank or output register), bank checker, ``make test-opbuf`` (a crossed B read and its keyed release).

Host read hold and issue order
------------------------------

Host traffic with more waiting reads than the hold table had entries, and
an error read between two reads of one ID, gave the cases below. The fixes
have not been through a review of their own.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR1
     - A COPY whose source reads are held at the vault, eight 1-beat host reads of its destination, then a read of another ID that meets nothing. The fifth waiting read found the four-entry hold table full and stayed in the read issue stage, and the free read returned only after the COPY completed (DR9 at five waiting reads).
     - medium
     - Every read burst has its own hold entry with the read's wait masks, start beat and length. A waiting read leaves the issue stage in the next cycle, and held reads whose waits have cleared are picked round-robin into a register in front of the issue stage.
     - ``host_waiting_reads``, and the host port checker (a waiting read is out of the issue stage one cycle later and never lands on an occupied entry).
   * - HR2
     - A held 64-beat read, a 1-beat read answered with SLVERR and a 2-beat read, all of one ID. The error read was marked issued when it was accepted, so the 2-beat read issued at once and held a granule that the long read needed later. The long read stopped after 60 beats and the host port never answered again.
     - high (hang)
     - A read is linked for issue order to the youngest older read of its ID that has pieces, so a read without pieces never stands in for the reads ahead of it. Response order keeps its link over every read.
     - ``host_error_read_order``, and the host port checker (pieces of one ID issue in acceptance order).

Descriptor ordering at acceptance
---------------------------------

The accept-time checks read HALTED, CTX_ENABLE and the region table when a
descriptor reaches the sequencer, which can be long after the host port
accepted it. The change below moves the ordering point to the acceptance.
It has not been through a review of its own.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DO1
     - A FILL accepted while six host writes wait behind a write whose B the vault holds, then a CONTROL write with HALT_CLEAR set after an INVALID descriptor. The FILL reached the sequencer after the clear and ran, where the arrival order makes it CANCELLED. An enable or region write a few cycles after a descriptor's acceptance changed its status in the same way, and STATUS read BUSY clear while the descriptor waited in the host port.
     - high
     - A write to CONTROL with HALT_CLEAR set, to CTX_ENABLE or to the region table holds PREADY low until every descriptor accepted up to its setup phase has passed the accept-time checks, and the host port accepts no descriptor meanwhile. BUSY counts a descriptor from its acceptance and a command until RING_PRODUCER has counted its record.
     - ``accept_halt_clear``, ``accept_enable``, ``accept_region``, ``accept_busy``, and the top, sequencer and host port checkers (no such write completes before the descriptors ahead of it are checked, no clear meets the accept pipeline, no descriptor is taken during the hold).
