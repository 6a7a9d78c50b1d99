Test plan
=========

Every top-level test drives the block through its ports only and checks
against the C reference model in ``dv/model``, which is written from
``interface.rst``. The testbench has one host AXI master, one vault model
per port with latency drawn uniformly from a range, reordering across IDs,
read interleaving, backpressure on every channel and error responses by
address, and an APB master. A test passes when every host response, every
completion record and the final memory image match the model, no bound
assertion fired, and the cycle watchdog did not expire. The operand buffer
and the sequencer also have testbenches of their own.

Tests are listed with their seeds and builds in ``dv/tests/tests.txt``. A
test that fails because a feature is not built yet, or because a target is
missed, stays in the list and has a line in ``dv/tests/known_issues.txt``
with the failure it expects and its reason. The expected failure is the end
of the test's FAIL line (``6 errors``, ``hung after``) and a fixed part of
its first error message. A listed line that ends in any other way, passes,
times out or stops on an assertion fails the run.

The host model and every vault model draw from generators of their own,
seeded from the test seed and a fixed stream number, and the cycle count is
updated after every monitor of a clock edge has read it. A test line
therefore simulates the same way in every build of the same RTL, whatever
order the simulator gives the processes of one edge.

Each line of the test list names its tier. ``make test`` runs the ``ci``
tier and ``make test-full`` runs every line. Line and branch coverage is
collected on the four-port builds and must reach 90% merged. Every ``cp_``
cover point of ``mpim_cover_checker`` must be hit at least once, unless
``dv/tests/known_uncovered.txt`` lists it with its reason.

The testbench builds at the shipped size (``full``, ``intmove``) and at four
ports and four commands (``full4``, ``intmove4``). At four ports the reset
test reaches 32 reads outstanding on every port, which the default sizes
cannot (see the reset section of ``interface.rst``), and the mutants of the
units without a testbench of their own run against ``intmove4``. The test
``fp_cases`` issues one command per directed binary32 or binary64 case of
``dv/tests/cases`` (subnormal, overflow, underflow, NaN, signed zero and
tie cases written by ``gen_fp_cases.py`` with softfloatpy) and compares the
result element and the record's flags with softfloat's.

Testbench checks
----------------

These checks run in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - model comparison
     - Every host read beat, every write response, every completion record
       and the final memory image against the model, applied in host-port
       arrival order. A host read of a ring slot whose record is not yet
       acknowledged must return the slot's previous contents or that record,
       whole
   * - ``IRQ_STATUS``
     - Checked by the model once the test has let every cause settle (engine
       idle, every record acknowledged). A clear written while a cause was
       pending leaves the bit unchecked until the next clear
   * - vault model
     - Engine bursts are one sector, host pieces stay inside one sector and
       on their own port, an engine read tag is never reused while
       outstanding, and no new engine read is issued while the port holds
       ENGINE_READ_TAGS engine reads. After the register is lowered, the
       old limit holds for 8 cycles and for reads already presented.
   * - ``mpim_top_checker``
     - Bound to the ports of ``mpim_top``: no VALID or READY output high in
       reset, valid held with a stable payload until ready on host B and R
       and vault AW, W and AR, every vault R burst matches an outstanding AR
       of its ID with the right length, at most 32 reads outstanding per
       port, no engine tag reused, no B without an outstanding AW of its
       ID, no host AW accepted without a W beat, and no host R beat of
       another ID inside an open read burst
   * - APB
     - Every PSLVERR and every read value that the model predicts, including
       ENGINE_READ_TAGS and its range check
   * - ``mpim_engine_checker``
     - Bound to ``mpim_top``: every engine read and every accepted link
       names a source sector not yet read or linked by the oldest running
       command owing it, or by the oldest command stopped in flight when no
       running command owes it. Every engine write names a destination
       sector of a running command not yet written. A command that never
       ran owns no read or write. A record with OK or WRITE_ERROR follows
       the return of every read or a link for each source sector, and the
       write and acknowledgement of each destination sector, of its
       command. A READ_ERROR record names the lowest erring sector, source
       A first, a command with a read error ends with READ_ERROR or
       CANCELLED, and a faulting or cancelled command has written nothing

Main path
---------

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Tests
   * - host pass-through
     - Random legal host reads and writes, illegal bursts with SLVERR, per-ID order
     - ``host_rw``, ``host_disjoint``, ``host_illegal``
   * - host reads of many IDs under load
     - 8 to 32 read IDs, each with several reads open, of 64 B, 256 B, up
       to 4 KiB, and 16 KiB as four bursts of one ID, beside host writes
       and a continuous stream of 16 KiB copies and adds. Vault latency,
       vault and host backpressure and ENGINE_READ_TAGS are drawn from the
       seed. Every R beat is checked per ID for order, RLAST and data, and
       every read must have been compared with the model. The test fails
       when no read waited behind an open read of its own ID, and prints
       the reads finished ahead of an older read of another ID, the R beats
       interleaved across IDs and the most read bytes open at once
     - ``host_multi_id``
   * - return ring laps
     - 3,000 host reads of 1 to 8 beats on 12 to 20 IDs over four
       consecutive sectors, up to 60 host accesses open, vault latency
       uniform over 1 to 320 cycles, RREADY high in 70% of cycles, and a
       write of 1 to 4 beats to one of the sectors after every 200 reads.
       Every read is compared with the model. The testbench follows the
       return ring of 256 granules from the ports, matching each host piece
       on AR to the oldest accepted read that has a piece of that address
       and length. A piece counts as reached when the granules offered after
       it fill the rest of the ring before its last host beat leaves. The
       test fails unless some piece is reached while the oldest read with
       pieces still to issue has already issued one, and prints both counts
     - ``host_return_laps``
   * - error read between reads of one ID
     - A COPY owes the upper half of a page while its first source sector
       is held at the vault. Three reads of ID 0 follow: the whole page
       (64 beats, which waits), a 1-beat read that is not 64-B aligned
       (SLVERR, no pieces) and a 2-beat read of sector 0, which overlaps
       nothing pending. Then 56 reads of 256 B on IDs 1 to 8 move the ring
       head 224 granules on, so a 2-beat read issued ahead of the long one
       would hold granules that the long read needs. None of the reads of
       ID 0 may be answered while held. After the release every burst must
       be answered within 6,000 cycles, in order per ID, with the model's
       data
     - ``host_error_read_order``
   * - cut-through bursts
     - Reads of 1, 2, 3, 4, 5, 8, 16 and 64 beats, three starts each (at
       a sector boundary and at two other 64-B offsets of a sector), one
       at a time on an idle engine, then 16 reads of those lengths back to
       back on one to three IDs. Vault latency is 1 to 4 cycles without vault stalls
       unless the line sets them. The whole sequence runs with RREADY high,
       toggling every cycle, random, and in stalls of 30 to 90 cycles with
       1 to 40 cycles high between them. Every read is compared with the
       model and must be answered within 30,000 cycles alone and 60,000
       queued. The test prints the longest gap between beats of a read
       alone with RREADY high
     - ``host_burst_cut_through``
   * - reverse arrival across IDs
     - 12 rounds of up to 63 reads (at most 100 pieces, 24 on a port) on
       16 to 32 IDs, each ID with several reads open. Legal reads are
       one beat or two beats, a quarter of them two beats across a
       sector boundary, each on sectors of its own that the vault holds.
       A fifth of the reads are illegal (unaligned, AxSIZE 5, FIXED,
       WRAP or crossing 4 KiB). Once every piece is at the vault, the
       sectors are released youngest first, one every one or two cycles,
       and RREADY is high, toggling, random or in long stalls by round.
       No legal read may be answered while held, and no illegal read
       ahead of a held read of its ID. Every beat is checked per ID for
       order, RLAST, response and data. The test fails unless some R
       beat follows a beat of another ID in the next cycle
     - ``host_return_reverse``
   * - return ring reuse
     - 36 pairs of a 4 KiB read and a one-beat read, on three and six
       IDs (a quarter of the one-beat reads share the long read's ID),
       with 8 to 12 reads open, vault latency 0 to 2 cycles unless the
       line sets it, and RREADY high for the first two thirds of the
       pairs, toggling for the next sixth and in long stalls for the
       last sixth. The testbench numbers the 256 granules in the order
       in which pieces are first presented on AR and follows each
       granule's host beat. The test fails unless the ring laps four
       times and some first vault beat of a granule lands before, in the
       same cycle as, or one cycle after the granule's previous host
       beat leaves. It prints those counts and the most granules of
       pieces offered and not yet answered in full
     - ``host_return_wrap``
   * - return shared across IDs
     - A long read X of 1, 2, 4, 8, 16 or 64 beats from a sector start and
       a short read Y of another ID, 1 or 2 beats inside one sector on
       another port than X's first, on an idle engine with RREADY high.
       Every piece is held at its vault until all are presented on AR.
       X's pieces are then let go at t0 and Y's at t0 + d, for d from -3 to
       3 cycles past the end of X's stream (the busiest port's vault beats
       at the rate, or X's host beats if that is longer). Each port
       presents a new beat at most once per period, which is 1, 2 or 3
       cycles or drawn from 1 to 4 for every beat, and sends the pieces
       of one read in address order. Y's AR is sent once X's pieces are
       at their ports, so that Y's request term is that of an idle host
       port. The added latency of X and of Y is taken as in
       ``target_host_latency``, every case prints its terms and the cycle
       of each read's last needed beat from t0, and every group of cases
       prints ``MEASURE host_return_share`` with its count, mean and
       worst. The test fails with one error naming the worst read if any
       read gains more than 4 cycles. The other parts of the test are
       two long reads of 4 to 64 beats and different IDs, starting on two
       ports up to 2 cycles apart, with a short read let go from 2 cycles
       after the later one (``pair``), rounds of 5 to 10 reads of 1 to 64
       beats on many IDs, a quarter of them sharing an ID with an earlier
       read of the round and each port at a rate of its own (``mix``),
       and the order of the problem report, with Y's AR in the cycle after
       X's and d of 0, 1 and 16 cycles past X's stream (``order``). In
       ``mix`` every read with an ID of its own in the round is measured,
       and those reads are let go 4 to 8 cycles apart, so that at most two
       of their first beats can meet. The ``rready`` line runs the other
       parts with RREADY high in 70% of cycles and checks only the data,
       ID, RLAST and per-ID order of every beat, which every line checks.
       ``+SHARE`` names the part, ``+SHARE_X``, ``+SHARE_RATE`` (0 for the
       drawn period) and ``+SHARE_Y`` limit the sweep to the listed values,
       ``+SHARE_STRIDE`` sets the step of d and ``+SHARE_ROUNDS`` the
       rounds of ``pair`` and ``mix``. Each four-port line of the ``ci``
       tier runs one slice of the sweep, and the ``full`` tier runs every
       d at four ports and the whole sweep in steps of 2 at full size
     - ``host_return_share``
   * - copy and fill
     - COPY and FILL of every length class, partial last sectors, zero length
     - ``copy``, ``fill``, ``partial``, ``zero_length``
   * - integer ops
     - Every integer opcode and type, vector and scalar B, every CMPSEL condition
     - ``int_ops``, ``cmpsel``
   * - accept checks
     - Each INVALID rule, UNSUPPORTED, CONTEXT_DISABLED, REGION_FAULT with the first bad sector rule
     - ``invalid``, ``region_fault``, ``ctx_disabled``, ``fp_ops``
   * - cancel and halt clear
     - Commands after a fault are CANCELLED until HALT_CLEAR, then run
     - ``cancel``, ``cancel_read_error``, ``vault_errors``, ``read_error_repeat``
   * - queue and ring full
     - Refused descriptors with SLVERR, a small ring whose records wait for
       RING_CONSUMER, host reads of the ring slots while records wait
     - ``queue_full``, ``ring_full``, ``copy_ring``
   * - interrupts
     - Each of the four causes sets its bit, a write to another register
       (including HALT_CLEAR and COUNTER_CLEAR) leaves IRQ_STATUS alone, a
       one clears exactly its bit, and ``irq_o`` follows IRQ_ENABLE
     - ``irq_status``
   * - counters after reset
     - Every counter reads 0 twenty cycles after reset, with no access or
       command since
     - ``counters_after_reset``
   * - long streams
     - More commands than queue entries, random lengths and opcodes, operands congruent modulo 8 KiB
     - ``stream``, ``random_mix``, ``aligned_8k``, ``copy_ring``
   * - lane bank clashes at command boundaries
     - 24 lane operations (12 at four ports) of 1 to 64 sectors, each with
       its A, B and destination starting on the banks of one of the last
       eight sectors of the previous command's operands, roles shuffled.
       Checked against the model, with ``MEASURE lane_clash_lanes_active``
       defined as in ``target_lanes``
     - ``lane_clash``
   * - floating point
     - FP opcodes on both types against C99 arithmetic, scalar B, partial sectors
     - ``fp_ops``, ``random_fp_mix``
   * - integer-and-move build
     - Every FP opcode and type gives UNSUPPORTED, the younger commands behind
       it are CANCELLED, integer and move commands behave as in the full build
     - ``fp_unsupported``, ``random_fp_mix`` and the integer tests on ``intmove``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Case
     - What the test does
     - Test
   * - destination overlapping a source
     - COPY and a lane operation with the destination k sectors above and
       below source A, and overlapping B, for k from 1 to 63 and lengths of
       1000 B to 16 KiB
     - ``overlap_offset``
   * - vault error on a forwarded sector
     - A producer writes D and a younger command reads D. With the error on
       one of the producer's own sources, the producer gets READ_ERROR and
       the reader CANCELLED. With the error on a sector of D, the reader's
       record is accepted as OK with the producer's data or as READ_ERROR
       on that sector, and the model follows whichever outcome occurred
     - ``error_after_forward``
   * - host write before the fetch
     - A host write to the source of a queued command after its doorbell,
       with vault reads held for 400 cycles or ENGINE_READ_TAGS at 1 behind
       a 16 KiB copy. The command must read the old data
     - ``write_before_fetch``
   * - starved oldest command
     - A 16 KiB add whose source waits for a host write, or for held vault
       reads, followed by 28 copies of 16 KiB with ENGINE_READ_TAGS at 32.
       FETCH_SLOT_STALL must be non-zero, so the buffer did fill
     - ``starved_oldest``
   * - reset with 32 reads outstanding
     - ENGINE_READ_TAGS at 32, vault reads held, 40 adds of 16 KiB, and
       64-B host reads that top up each port to 32 reads. Every port must
       hold 32 reads when reset is asserted. Reset, then a descriptor and a
       host read accepted in the first cycle after reset, and traffic after
       it
     - ``reset_traffic``
   * - long host read
     - A 16 KiB host read as four 4 KiB bursts of one ID beside a
       continuous 16 KiB copy stream, then two such reads of two IDs at
       once with 64-B and 256-B reads of other IDs between them, then a
       single burst of 256 beats, which crosses 4 KiB and must get SLVERR
       on every beat. Every beat must match the model, and every port must
       carry at least one engine beat in four cycles while the reads are
       outstanding
     - ``host_long_read``
   * - lowering the tag limit
     - ENGINE_READ_TAGS lowered from 32 to 4 with more than 4 reads
       outstanding on a port, then to 2. The vault model checks that no new
       engine read exceeds the new limit
     - ``lower_read_tags``

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Case
     - What the test does
     - Test
   * - DR1
     - Lane op to lane op, lane op to COPY and COPY to lane op chains under random latency
     - ``dependent_chains``
   * - DR2
     - FILL of 128 B then a whole-sector COPY, a full then a partial write of one sector then a reader, a lane op ending inside a sector then readers
     - ``partial_producer``
   * - DR3, R1
     - 120 random commands over 16 buffers with sources drawn from recent destinations, and the R1 sequence
     - ``stale_column``
   * - DR4
     - X writes D, Z reads D, X completes, a host write to D completes, then Y reads D
     - ``forward_after_complete``
   * - DR6
     - Ring of four records full, a read-error fault behind a finished command, a host read held on a younger destination, then host reads of the ring, which must complete before the ring is serviced
     - ``ring_fault_hold``
   * - DR7
     - INVALID, UNSUPPORTED (or an executed FADD on the full build), REGION_FAULT and CONTEXT_DISABLED between a 16 KiB add and younger writers
     - ``accept_fault_writer``
   * - DR8
     - The same arrivals, with a read-error fault and cancelled commands, on four latency ranges with a reset between them. Records and image must be identical across the ranges
     - ``fault_latency_seeds``
   * - DR9
     - No-hazard host reads behind a held read and behind reads of other IDs
     - ``target_host_latency``
   * - DR10, DR12, AR1
     - The lane and copy targets with the ring on a data port, unaligned and 8 KiB aligned operands. The lane test prints the most RREADY-low cycles of any port
     - ``target_lanes``, ``target_copy``
   * - DR13
     - Host share with 64-B and 256-B host reads and writes
     - ``target_host_share``
   * - R3
     - A host write between a producer and a reader of its result
     - ``host_write_between``
   * - AR4
     - FILLs of 128 B to 4 KiB between 16 KiB copies on the same ports
     - ``fill_under_copy``
   * - order model
     - A read error on a command already cancelled raises no second fault, and three commands writing one sector
     - ``cancelled_read_error``, ``same_sector_writes``

Ordering at the ports
---------------------

These tests hold vault traffic of chosen sectors or ports (B responses,
WREADY or read data) for a fixed number of cycles, so that the case under
test lasts long enough to be seen at the ports.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Case
     - What the test does
     - Test
   * - forwarding behind held writes
     - A producer of 4 KiB (COPY, then a lane operation) whose destination
       B responses are held for 3,000 cycles, read whole by a younger COPY
       and as source B of a younger lane operation, both writing elsewhere.
       A third round holds WREADY on the one port of a single-sector
       producer while the readers write on another port. The producer's
       source A is congruent with its destination, and its last source
       sector is held for the first 1,000 cycles, so its result stays in the
       buffer until both readers are fetched. No reader sector may be read
       while held, and the linked reader sectors, counted as reader sectors
       that no vault read served, must be at least the sectors of both
       readers, because source A of the COPY and source B of the lane
       operation both link. The
       test prints ``MEASURE forwarded_sectors`` and whether the readers'
       first writes left before the release. The image and records must
       match the model
     - ``forward_hold``
   * - read error after a possible forward
     - A 4 KiB COPY whose source sector 12 carries a read error, held for
       2,500 cycles, so that its other sectors can reach a younger COPY and
       a younger lane operation that read its destination. The producer gets
       READ_ERROR, the readers and an independent COPY are CANCELLED, a
       command accepted after HALT_CLEAR reads the untouched destination, and
       no engine write to the producer's or any cancelled command's
       destination may reach the vault. Run on three latency ranges with a
       reset between them, with identical records and image
     - ``forward_error``
   * - accesses behind a waiting host write
     - A 4 KiB COPY whose first source sector is held for 4,000 cycles, a
       host write to its destination, then four host writes and four host
       reads of other ranges and a descriptor touching nothing pending, on
       IDs of their own. The same accesses run first without the waiting
       write. Each must finish, and the later command must issue its first
       read, within 2,000 cycles of its time without the waiting write,
       which separates an access that passed (tens to hundreds of cycles)
       from one held until the release. The waiting write must not complete
       before the release
     - ``host_wait_disjoint``
   * - links to a COPY or FILL producer
     - Behind an older copy whose held source read stops the release
       frontier, a 4 KiB COPY or FILL producer is read by a COPY at offset
       0 and at three sectors, and by a lane operation. Each whole producer
       sector must link, also when the producer's result lies in other
       banks than the reader's sectors, and no such reader sector may be
       read from the vault. A producer with a partial last sector leaves
       exactly that sector to be read from the vault. The image and records
       must match the model
     - ``forward_link``
   * - waiting writes held by piece
     - A COPY owes sectors 0 to 7 of a 4 KiB page while its first source
       sector is held at the vault. Three writes wait (1 KiB over sectors 6
       to 9, 64 B on sector 1 and 128 B on sector 2). A later write that
       overlaps nothing, a read and a descriptor must finish while the hold
       is on, sectors 8 and 9 must reach the vault early and sectors 6 and
       7 must not, no waiting write may return B early, and the later
       command must read its source early. After the release the page is
       read back, and the image and records must match the model
     - ``host_hold_pieces``
   * - many waiting reads
     - A 2 KiB COPY whose eight source sectors are all held at the vault,
       at a vault latency of 2 to 6 cycles. Eight 1-beat reads of its
       destination sectors on IDs 1 to 8 must wait. A 2-beat read of ID 100
       of a sector that nothing touches, a 2-beat write and a descriptor
       that overlap nothing follow. Within 1,500 cycles, while the hold is
       on, the read, the write and the descriptor must be answered, the
       later command must read its source, and none of the eight reads may
       be answered. The added latency of the read of ID 100 is taken as in
       ``target_host_latency`` and must be at most 4 cycles
     - ``host_waiting_reads``
   * - lane-operation links
     - Groups of three or four commands on congruent operands, whose oldest
       command has one source read held at the vault for 1,000 cycles, so
       no command of the group writes or becomes data-complete while held:
       a chain c = a + b, e = c + d, f = g * c and an FMA of e and f, a
       compare-and-select, an integer op and a MIN of c with itself, readers
       at a sector offset and a COPY of a lane result. Every whole producer
       sector read as source A or B must link and is never read from the
       vault. The negative rounds have a producer with a partial last
       sector read as B and as A (that sector is read once, after the
       hold), two queued writers of c (each reader waits whole and reads
       every sector after the hold). A producer whose source A is not
       congruent with its destination has its result in other banks than
       its readers' sectors, and every reader sector links all the same.
       While held, a sector with a queued writer must not be
       read at all, and the others at most once for each reader. Read
       counts in all are exact. The image and records must match the model
     - ``lane_link``
   * - read error after a lane link
     - An add of 16 sectors (8 at four ports) with read errors on source A
       sector 1 and on source B just past its middle sector, both held for
       2,000 cycles while an add, a multiply and a compare-and-select link
       to its result. The producer gets READ_ERROR
       on operand A, the readers and a later COPY are CANCELLED, no write
       of any of them reaches the vault, and the destination is not read
       before the fault. Run on three latency ranges with a reset between
       them, with identical records and image
     - ``lane_link_error``
   * - no link to a stale producer
     - An older writer W1 of sectors s and s + 1 is held short of
       data-complete by WREADY on the port of s + 1. A COPY of s links to
       W1, a younger FILL or COPY W2 of s completes (both writes of s
       acknowledged within 5,000 cycles), and then a COPY or a lane
       operation reads s. It must read W2's data, checked by the model
     - ``link_stale_producer``
   * - links against the oldest command's reserve
     - Sixteen 33-sector COPYs whose sources start on port 0 fill bank 0
       while the first one's sector 1 is held at the vault for 3,000 cycles.
       A one-sector COPY of a port-0 source follows, then eight adds whose A
       and B are the destinations of two producers each and seven COPYs of
       producer destinations, which start on ports 1 to 16, so that links
       reach every bank-0 slot. No producer destination may be read while
       held, and the queue must drain under the cycle watchdog with the
       model's image and records. At least one reader sector must link. The
       reads of the 46 reader sectors whose producer slot lies in bank 0
       are printed, not bounded, because the number of links that the cap
       admits depends on which command is the oldest still allocating when
       each link is checked. Full size only
     - ``reserve_links``
   * - both sources on one result
     - FADD D = X + Y then FMUL E = D * D (ADD and ADD in the
       integer-and-move build) on congruent operands, with X's last sector
       held for 1,000 cycles. D must not be read from the vault at all, both sources of
       every E sector linking to one slot. Then twelve such pairs of 16 KiB
       (six of 4 KiB at four ports) run free and print ``MEASURE
       shared_source_lanes_active`` and the reads of D
     - ``shared_source``
   * - links to results in other banks
     - Behind a COPY producer whose held source sector stops the release for
       1,000 cycles, a COPY result and a lane result, each in other banks
       than the readers' sectors, are read by a lane operation as A and B,
       by a COPY, and in a second round by a lane operation as B only.
       Neither producer destination may be read from the vault, during the
       hold or after it
     - ``cross_bank_link``
   * - read error after a source B link
     - An add whose result lies in other banks than its readers, with a read
       error on its source A held for 2,000 cycles while a multiply links
       the result as B and an add links it as A and B. The producer gets
       READ_ERROR, the readers and a later COPY are CANCELLED and write
       nothing, and the destination is read exactly once, by a COPY
       accepted after HALT_CLEAR
     - ``link_b_error``
   * - flush of a cancelled reader
     - A COPY and an add of three sectors, whose results lie in banks 1 to
       3, have their last source sector held for 1,000 cycles while a lane
       operation links both as A and B. Its operands start one sector
       ahead of the producers' destinations, and its first source A sector
       is held until the fault is taken, so the lanes never pass its first
       sector. A COPY accepted between the producers and the reader faults
       on its held source after the producers complete, and the reader is
       cancelled while it holds six link uses in three banks. Neither destination may be read
       from the vault, and no cancelled command may write. Before and after,
       16 KiB adds with ENGINE_READ_TAGS at 32
       and every vault read held for 4,000 cycles are issued, and the most
       engine reads held on each port must lie within the bounds of the
       reset section of ``interface.rst`` (26 to 32 at four ports, 26 to 30
       at full size). After the flush every port must reach the same
       figure as before it, which shows that every slot is free again. No
       register gives the buffer's occupancy
     - ``link_flush``
   * - use limit
     - Eight single-sector adds with scalar B read one COPY result as A,
       behind an older lane operation whose source read is held for 1,000
       cycles, so that no link use is given back while held. Six link and
       two are refused at the use limit, so the COPY's destination is read
       from the vault exactly twice, after the hold. Full size only, since
       it needs ten queue entries
     - ``link_use_limit``
   * - order of two read errors
     - Adds with read errors on both sources, at sector offsets (A, B) of
       (5, 1), (1, 1) and (2, 6), not held, on three latency ranges. The
       record must name the sector that the model gives
     - ``read_error_order``

Acceptance order, records and counters
--------------------------------------

A descriptor is ordered against APB writes from the cycle of its AW and W
handshake, and counts for BUSY from the cycle after it. The acceptance
tests race one FILL against one APB write. The lead of the write is swept
so that it completes from at least three cycles before to at least ten
cycles after the descriptor's acceptance. The sweep is then repeated with
the descriptor held in the host port, behind a host write (ID 1) whose B
the vault keeps for 300 cycles and six writes of the same 64 bytes from IDs 2 to 7, and
there the write completes up to at least 30 cycles after the acceptance.
The model applies the write and the descriptor in the order of their
handshakes, with the descriptor first when both fall in one cycle, and
gives the status from that order. HALT_CLEAR is written after every race,
so that a wrong status does not carry into the next one. Each test prints
the offsets it reached and fails when they do not span both sides.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Case
     - What the test does
     - Test
   * - HALT_CLEAR
     - HALTED is set by an INVALID descriptor before each race. The FILL
       is CANCELLED when it is accepted up to the cycle in which the clear
       completes, and runs when accepted later
     - ``accept_halt_clear``
   * - context enable
     - CTX_ENABLE bit 5 is set, and in a second sweep cleared, against a
       FILL of context 5, which is CONTEXT_DISABLED exactly when accepted
       with the bit clear
     - ``accept_enable``
   * - region table
     - Regions 0 and 1 grant everything around a 16-sector window, and
       region 2 grants the window by one CTRL write, or revokes it. The
       FILL in the window gets REGION_FAULT when accepted without the grant
     - ``accept_region``
   * - BUSY and BUSY_CYCLES
     - STATUS is polled while a FILL waits behind held write pieces and
       while one is accepted alone. Every poll from the acceptance to the
       B handshake of the record write must show BUSY. BUSY_CYCLES, cleared
       before each round, must lie within two cycles of the span of busy
       polls and of the span between the idle polls around them, and must
       cover the cycles from the acceptance to that B handshake
     - ``accept_busy``
   * - host access beside a descriptor
     - A host read, and in a second pass a host write of one 64-byte beat,
       meets the first or the last sector of the destination, source A or
       source B of an integer ADD of 256 to 1,024 bytes. Reads are accepted
       from three cycles before to three cycles after the descriptor, the
       same cycle included, and writes from four before to four after, so
       that both orders are reached back to back. The launch is repeated
       until every offset is reached on every operand. The read data and
       the final image must match the model
     - ``descorder_host``
   * - BUSY in every cycle around an acceptance
     - STATUS is read back to back, one read in three cycles, while a FILL,
       a zero-length COPY, an INVALID descriptor and a FILL of a disabled
       context are each accepted alone. The launch is moved until reads
       are set up at every offset from three cycles before to ten cycles
       after the acceptance. A FILL is also accepted from three cycles
       before to three cycles after the B handshake of the record ahead of
       it, which the vault keeps until then. BUSY must be clear in every read
       set up before the first acceptance of a round and set in every read
       set up from the cycle after an acceptance to the B handshake of its
       record write, where a record counts once every older one is
       acknowledged.
       The test prints the reads and the errors at each offset
     - ``descorder_busy``
   * - APB writes between back-to-back descriptors
     - Up to six descriptors of context 5, FILLs in the window of region 2
       and zero-length COPYs, are sent without a gap. A write that clears or
       sets CTX_ENABLE bit 5, or revokes region 2, is launched so that its
       setup phase falls before, between and after them, and every position
       between two descriptors must be reached. Each status must be the
       model's, and no descriptor may be accepted from the cycle after the
       setup phase of the write to the cycle in which it completes
     - ``descorder_burst``
   * - AW and W apart
     - A FILL, a two-beat host write into its destination, an aperture write
       with a partial strobe and a COPY of that destination are sent with
       AWVALID raised one or three cycles after
       WVALID, WVALID raised after AWVALID, or both together. They meet a
       CTX_ENABLE write launched among them, and in a second pass a
       CTX_ENABLE write held by a descriptor that waits behind host write
       pieces whose B the vault keeps for 150 cycles. That write must not
       complete before the release. The first W beat of every burst must be
       accepted together with its AW, no descriptor may be accepted while a
       write is held, and the statuses and the final image must match the
       model
     - ``descorder_skew``
   * - record write errors
     - The ring holds 32 records (RING_SIZE 5) and the vault answers every
       write to ring sectors 1 and 3 with SLVERR or DECERR, under 100 short
       FILLs and zero-length COPYs. WRITE_ERRORS must equal the model's
       count, which adds one for every WRITE_ERROR record and one for every
       record write that got an error, and IRQ_STATUS.WRITE_ERROR must be
       set. Every record must still be counted by RING_PRODUCER
     - ``record_write_errors``
   * - FP flags of stopped commands
     - An FMUL of 512 bytes of binary32 whose elements all overflow. In the
       first case source A's second sector answers with an error held for
       150 cycles, and in the second an older COPY's source read is held
       with an error for 300 cycles. LANES_ACTIVE must show a computed
       sector before the release, and the READ_ERROR and CANCELLED records
       must carry no flags. A clean FMUL after the clear carries OF and NX.
       Full build only
     - ``record_fp_flags``
   * - full ring held
     - With RING_SIZE 0 and no consumer, one record is written and
       acknowledged, and then a full queue of FILLs and zero-length COPYs
       waits for 600 cycles with the bound checkers on. RING_PRODUCER must
       stay at one
     - ``ring_full_hold``
   * - disabled commands among running ones
     - CTX_ENABLE is 0x00FF and the ring holds one record, so that records
       wait for the consumer. Twelve rounds interleave FILLs and COPYs of
       disabled contexts with FILLs, COPYs and adds of enabled contexts on
       the same and overlapping sectors
     - ``ctx_disabled_overlap``
   * - write after a cancelled command
     - A COPY with a read error, a FILL of sector range S that it cancels,
       HALT_CLEAR, and then a FILL or a COPY that writes S, with records
       waiting for a ring of one record. Six rounds
     - ``cancel_then_write``

Random tests
------------

``random_overlap`` runs random commands of every opcode the build has over
twelve 4 KiB buffers, with host reads and writes inside the same buffers,
so that host accesses meet command ranges on every rule of the ordering
table. Each seed draws its own latency, backpressure and host gaps, which
gives a different host interleaving. ``random_chain`` builds four groups of
random dependent commands (up to six at full size, four at four ports) on
congruent buffers, with sources drawn mostly from earlier destinations of
the group and partial last sectors. Each group is held and checked like
``lane_link``. The read count of every source sector is predicted by the
link rule, with the walkers' order added: each port's walker visits the
group in command order and sector order, and a sector that waits stops it
until the release. A later link candidate on that port, or one whose
producer's result was still to be placed by such a walker, may then find
its producer data-complete, so it is allowed to read once or not at all. No
slot is given more than four links, and in every bank the sum that the
Forwarding section of ``interface.rst`` gives for the link cap stays below
26, counting a sector that may link or read in both banks. Twelve
free-running commands with host reads and writes over the same buffers
follow each group.
``random_fp_mix`` mixes FP commands
with integer and move commands on both builds.

Targets
-------

Each target test prints one line ``TARGET <name> <figure> <limit>`` and
fails when the figure misses the limit of ``interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Target
     - Measurement
     - Test
   * - lanes active
     - LANES_ACTIVE over the cycles from the first R beat of the first
       command's sector 0 of A or B, whichever is later, to the last engine
       W beat. That window contains the specified one, so the figure is
       never above the specified one. LANES_ACTIVE must equal the sectors
       that the commands computed (1,536 for 24 adds of 16 KiB)
     - ``target_lanes``, with ``+ALIGNED`` for 8 KiB aligned operands
   * - vault data-beat slots
     - R and W beats over all ports divided by 32 times the cycles from the
       first R beat to the last W beat, 48 copies of 16 KiB
     - ``target_copy``
   * - host read latency
     - The request, back-pressure and response terms of ``interface.rst``
       for every read of 64 B and 256 B, idle, under 24 queued 16 KiB adds,
       and behind a held read and eight reads of other IDs. Each measured
       read has an ID of its own. Every read prints its three terms and
       their sum, each phase prints ``MEASURE host_latency_<phase>`` with
       the mean and worst of each, and the worst sum of each phase is
       checked against the limit. In the loaded phase 16 KiB adds are
       issued until the last measured read has returned, and every port
       must carry an engine beat in four cycles meanwhile. A read whose
       terms cannot all be taken fails the test
     - ``target_host_latency``
   * - host share
     - Host beats over all beats on each of eight ports that the host
       targets, over 3,000 cycles of a continuous 16 KiB copy stream, with
       64-B or 256-B host reads and writes. Each port must also carry at
       least one engine beat in four cycles, or the test fails
     - ``target_host_share``, with ``+HOST_256``
   * - host read latency phases
     - The same terms for 64-B reads only, with the held read and the reads
       of other IDs in phases of their own, at full size and at four ports
     - ``host_latency_phases``
   * - idle host read latency
     - The same terms for single reads of 1, 2 and 8 beats on an idle
       engine, eight of each at the four 64-B offsets of a sector, each
       with an address and an ID of its own, then twelve more with RREADY
       low until the read's first RVALID. The worst sum of each length and
       of the RREADY-low reads is checked against the limit of 4 cycles
     - ``host_idle_latency``
   * - host read beside a streaming burst
     - The same terms on an idle engine with RREADY high for a 256-B read
       X (ID 1) of a whole sector on port 1 and a 64-B read Y (ID 2) at
       the start of a sector on port 2, accepted one cycle after X. Each
       sector is held at its vault and let go so that X's data is first
       presented 39 cycles after X's AR and Y's ``d`` cycles after X's,
       for ``d`` from -2 to 14, beats back to back. The sweep runs alone,
       with a one-beat read Z (ID 3) on port 0, accepted one cycle before
       X, whose data comes 160 cycles after X's, and with Z's data 10
       cycles after Y's. The test fails when an AR or a first vault beat
       misses its cycle. It prints the terms of X and Y and the cycles of
       their R beats for every case, and checks the worst sum of X and Y
       against the limit of 4 cycles
     - ``host_return_interleave``
   * - host share on few ports
     - As ``target_host_share``, with host reads and writes aimed at two
       ports and queued independently at up to 0.4 beats per cycle per port
       while fewer than 16 of each wait. The test prints the beats offered
       to each port, and each must get at least 1/8
     - ``target_host_share_ports``, with ``+HOST_256``

A vault port moves one 32-byte beat per cycle, reads and writes together.
The host-share target gives host pieces one beat in eight of a port while
they wait, so it can be checked only where the host offers a port more
than 4 bytes per cycle. The host port moves at most 64 bytes per cycle in
each direction, which spread over 32 ports is exactly 4 bytes per cycle of
reads and 4 of writes per port, and pass-through reads are also limited by
the return slots (about 11 bytes per cycle in all for 64-B reads at 100 to
250 cycles of latency). ``target_host_share`` spreads its accesses over
eight ports, where writes alone can offer a port 8 bytes per cycle.
``target_host_share_ports`` aims them at two ports, so that only the port's
own arbitration can hold the host below one eighth.

``host_write_share`` runs on the four-port build, where the host can offer
more than one eighth of every port. It offers about a fifth of each port as
256-B writes beside a continuous 16 KiB copy stream and requires a host
share of at least one eighth on every port. ``first_read_latency`` applies
the host read latency bound to a read accepted in the first cycle after
reset and to the same read on an idle engine later.

The four target tests above measure at 32 ports and 32 queue entries and fail
at once with that reason on a smaller build.

Two measurements have no specified limit and assert correctness only.
``passthrough`` prints ``MEASURE passthrough_64`` and
``MEASURE passthrough_256``, the bytes per cycle of 1,024 host reads of
that size spread over the ports with an idle engine and 100 to 250 cycles
of latency. ``wgap`` runs 24 copies of 16 KiB with zero vault latency and
no backpressure, and fails when a port drives WVALID low between two
engine write bursts while the second is due, that is more than 16 cycles
after every source read of its command and of every older command has
returned. It also fails when a port writes another number of engine bursts
than the commands have sectors on it. It prints ``MEASURE wgap_cycles``,
the lost beat slots over all ports, and ``MEASURE wgap_longest_run_<port>``,
the most engine W beats that a port moved while WVALID stayed high, which
is a measurement without a limit.
``+WGAP_BYTES`` sets the bytes per copy (a multiple of 256, 16,384 unless
set). The four-port line runs 2 KiB copies, which give every port two
sectors per command as 16 KiB copies do at full size.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/sva/mpim_cover_checker.sv``, bound to the ports of ``mpim_top``. They
see only the ports, so every point is defined by traffic and register
values. A record is joined to its descriptor by SEQ.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Hit when
   * - ``g_opcode[o].g_type[t].g_allowed.cp_opcode_type``
     - a record with status OK or WRITE_ERROR for each allowed opcode and type
   * - ``g_status[s].cp_status``
     - a record with each of the eight status codes
   * - ``g_cond[c].cp_cmpsel_cond``, ``cp_b_scalar_integer``, ``cp_b_scalar_fp``
     - an executed CMPSEL of each condition, an executed scalar-B command
   * - ``g_flag[f].cp_fp_flag``, ``g_fault_operand[n].cp_fault_operand``
     - each sticky flag in a record, each fault operand A, B, destination
   * - ``cp_zero_length``, ``cp_full_length``
     - an executed command of 0 and of 16384 bytes
   * - ``cp_partial_copy``, ``cp_partial_fill``, ``cp_partial_two_sources``,
       ``cp_partial_scalar_b``
     - an executed command with a partial last sector on each operand kind
   * - ``cp_descriptor_refused``, ``cp_queue_full``
     - a descriptor answered SLVERR, STATUS read with FREE_ENTRIES zero
   * - ``cp_ring_full``, ``cp_ring_wrap``, ``cp_ring_wait``
     - records written up to the ring size past RING_CONSUMER, a record in
       its second lap, RING_WAIT read non-zero
   * - ``cp_halted``, ``cp_halt_clear``, ``cp_counter_clear``, ``cp_apb_slverr``
     - STATUS read with HALTED set, each CONTROL bit written, a PSLVERR
   * - ``g_irq[i].cp_irq_cause``, ``cp_irq_out``
     - IRQ_STATUS read with each cause set, ``irq_o`` high
   * - ``cp_fetch_slot_stall``, ``cp_host_held``
     - FETCH_SLOT_STALL (buffer full) and HOST_HELD read non-zero
   * - ``cp_host_read_reordered``
     - a host read burst returned ahead of an older read of another ID
   * - ``cp_host_read_slverr``, ``cp_host_write_slverr``, ``cp_host_illegal_read``
     - host error responses and an illegal read burst
   * - ``cp_engine_tags_full``, ``cp_port_reads_32``
     - a port with ENGINE_READ_TAGS engine reads outstanding, a port with 32
       reads outstanding
   * - ``cp_engine_read_error``, ``cp_engine_write_error``, ``cp_record_write_error``
     - an error response to an engine read, an engine write and a record write
   * - ``cp_host_piece_with_engine_reads``, ``cp_host_write_beside_engine_write``
     - a host read piece issued while the engine holds its tags, a host write
       piece issued while the port's W channel is busy
   * - ``cp_reset_under_traffic``, ``cp_first_cycle_read``, ``cp_first_cycle_write``
     - reset asserted with vault traffic outstanding, a host read and a host
       write accepted in the first cycle a master can drive after reset

Two planned points cannot be seen at the ports and have no cover point: a
full hold table and a bank allocation granted from the reserve. The unit
checkers are the place for them.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal`` at four
ports and four queue entries. A property is an immediate assertion over
history registers of its harness, and the same property is a concurrent
assertion in a bound checker that every top-level test runs. A task passes
only when SymbiYosys reports PASS. A task that fails, ends undecided or runs
past ``FORMAL_TIMEOUT`` (900 s) fails the target.

.. list-table::
   :header-rows: 1
   :widths: 22 40 12 26

   * - Harness
     - Tasks
     - Depth
     - Checker in simulation
   * - ``mpim_sequencer_formal``
     - ``records``, ``read_error``, ``release``, ``host_wait``, ``fault``,
       ``fault_no_clear``, ``progress``
     - 18, progress 32
     - ``mpim_invariants_checker``
   * - ``mpim_vault_port_formal``
     - ``axi``, ``engine``, ``engine_always_ready``, ``host``
     - 12
     - ``mpim_invariants_checker``
   * - ``mpim_engine_formal``
     - ``reach``, ``safety``, ``progress`` (``make formal-engine`` only)
     - see below
     - ``mpim_engine_checker``, ``mpim_invariants_checker``

Engine harness
~~~~~~~~~~~~~~

The engine harness connects the sequencer, fetch, operand buffer, writeback
and four vault ports as ``mpim_top`` does, with four slots per bank, a
reserve of one slot and two engine read tags per port. Descriptors are
driven in place of the host port. The registers are constants: one region
over the whole space with every permission, every context enabled, a ring
of 16 records at sector 0x80 that software consumes at once, and no
HALT_CLEAR. Every vault is a free AXI slave (``mpim_vault_slave_formal``).
It takes addresses and data at will, answers any open read burst beat by
beat and any write whose address and last beat it has taken, gives OKAY or
SLVERR on each, and holds a response until it is taken. Read data is zero
and flops without reset start at zero, so the data paths fold away.

A run has four commands, each a COPY or a FILL of up to 1 KiB, so every
sector of a command lies on its own port. Sources of different operands and
destinations of different commands never share a sector, which lets every
vault access name its command. A source may meet an older or a younger
destination, so forwarding, source waits and held writes stay in. The
lanes are replaced by ``mpim_lanes_formal``, which drives the lanes' done
pointer one lookup latency behind the tail and no lane request, lookup,
buffer access or flag. Lane operations are therefore not run.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Task
     - Property
   * - ``safety``
     - Every engine read and every accepted link names a sector that a
       command requested and that has not been read or linked before.
       Every engine write names a destination sector not written before.
       A record with OK or WRITE_ERROR follows the return of every read and
       the acknowledgement of every write of its command. A READ_ERROR
       record names the failing sector of lowest offset that the vault
       answered with an error, source A first. A command with a read error
       ends with READ_ERROR or CANCELLED, a faulting or cancelled command
       writes nothing, and no write of a command younger than a faulted one
       is issued.
   * - ``reach``
     - A COPY of four sectors ends with an OK record. The vault answers at
       once (``MPIM_FORMAL_EAGER``), and the task expects the assertion to
       fail. The depth of its trace is the depth of a complete command.
   * - ``progress``
     - While every vault takes and answers each transfer within three
       cycles, the oldest command retires within 80 cycles.

The engine tasks use ``abc bmc3``. On this harness a cover run of
``smtbmc`` with bitwuzla needed about seven minutes to reach step 17, and
``abc bmc3`` nine seconds. Each task first spends 8 to 14 minutes in Yosys
on a shared eight-core host, most of it folding the data paths away. The
depths below were reached in this session on that host under a load of
about 25, and none of them covers a complete command.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Task
     - Depth set
     - Result
   * - ``reach``
     - 80
     - No four-sector COPY ended with its record in cycles 0 to 51 (52
       steps in 38 minutes). Step 52 did not finish in the next 9 minutes.
       The run used the vault slave before its write-response tracking was
       corrected, which could hold back a write response when a W burst
       ends before its address is taken. The depth of a complete command
       is not yet known
   * - ``safety``
     - 64
     - No violation in cycles 0 to 15 (16 steps in 16 minutes). Step 16 did
       not finish in the next 24 minutes. The run used the vault slave
       before its write-response tracking was corrected. Undecided at the
       depth set
   * - ``progress``
     - 96
     - Not run. Undecided

The depth set for ``safety`` is meant to cover the first command of a run
from its descriptor to its record, and ``progress`` needs more steps than
its bound. Both wait for the ``reach`` trace to fix the depth. Until then
the engine tasks stay out of ``make formal`` and are listed in
``dv/tests/known_issues.txt``, and the properties are checked in simulation
only, by ``mpim_engine_checker`` and by the progress assertion of
``mpim_invariants_checker``.

Continuous integration
----------------------

CI runs ``.ci/run`` in a fresh clone with an empty home folder. The script
installs ccache from Debian when it is missing, fails when any other tool is
missing, and keeps every cache in ``build/``. Three groups run side by side
and share no files: lint, elab and formal, then ``make test`` followed by
``make coverage-report``, and ``make mutants``. With six or more cores the
three groups start together. With fewer cores ``make mutants`` starts when
``make coverage-report`` has finished, so that only one group of builds
runs beside the static group. The exit code, wall time and processor time
(user and system) of each step are printed with the totals and the load
average, because the wall time depends on what else runs on the machine.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Step
     - What it runs
     - Requirement
   * - ``make lint``
     - Verilator ``-Wall`` and slang on ``mpim_full`` and ``mpim_intmove``
     - lint of each shipped build
   * - ``make elab``
     - Yosys reads each build at full size with its hierarchy kept and
       finds no latch, no undriven or multiply driven net and no
       combinational loop inside a module. A second run reads each build
       flattened at four ports and four commands and finds no
       combinational loop across modules
     - elab
   * - ``make formal``
     - The sequencer and vault port proofs of ``dv/formal``
     - formal, except the engine-level proofs
   * - ``make test``
     - The model self-check, the sequencer, operand-buffer and FMA
       testbenches, and the ``ci`` tier of the test list
     - test, and the stated targets
   * - ``make coverage-report``
     - Line and branch coverage of the four-port runs of ``make test``,
       and the ``cp_`` cover points
     - coverage
   * - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` whose unit is listed in
       ``dv/mutants/enabled_units.txt``
     - mutants

Every four-port line of the test list is in the ``ci`` tier. The full-size
lines, the target
measurements among them, run only in ``make test-full``, because a
full-size testbench build takes about ten minutes of CPU time and the
target tests run for long at full size, which CI cannot afford on two
cores. CI checks the shipped sizes by lint and elab, and the targets and
the full-size figures of the README come from ``make test-full``. The
corner cases of a destination overlapping a source, a vault error on a
forwarded sector and a host write before the fetch also have four-port
lines in the ``ci`` tier. ``make test`` runs one seed of each unit
testbench, and ``make test-full`` all of their seeds.

Mutants
~~~~~~~

A row of the mutant table names one test. A unit row names a make target of
a unit testbench with one seed, on the smallest configuration that reaches
its line (the sequencer rows use the four-entry, four-port configuration).
A top-level row names a test on
``intmove4`` and sets its cycle watchdog (``+TIMEOUT``) to about four times
the cycles that test takes on the unchanged design, so that a mutant that
hangs the block fails in seconds rather than after the default 400,000
cycles. Every watchdog value is checked by the baseline run, in which the
row's test must pass on the unchanged tree. A unit row's target must pass
there too, or the row is reported untested and the step fails.

Each mutant is built in a copy of the tree. The modules that carry a
top-level mutant are kept as classes of their own (``no_inline``), the C++
files are not grouped and the precompiled header is not used, so ccache
serves every file of a copy except the few of the mutated module (and, for
some mutants, of testbench code scheduled with it). The baseline build
fills the cache. These options apply to the mutant copies only, and ``make test``
builds as before.

A row can instead name an equivalence check, ``eqy:`` followed by the name
of an eqy configuration in ``dv/mutants``. The mutated file of the copy is
compared with the tree, and the row passes when every partition is proved
equivalent. M20, the reset value of the valid flop of the next free tag in
``mpim_vault_port_tags``, is checked this way on one vault port, where that
module keeps both the host read tags and the host write tags. Its harness
(``mpim_vault_port_reset_env``) starts the port in reset and keeps the host
read valid low in the first cycle after reset, as ``mpim_host_read`` does,
because that valid is gated by ``rhaz_valid_q``, which resets low. The two
tag valid flops, the AR hold and room flops, the host AW valid flop and the
harness signals are left unmatched, so that their reset values lie inside
the partitions that use them, and ``abc pdr`` proves those partitions. Only
flops and the harness ports are cut points, because a cut at the tags'
own ports would free their hold input.

Rows whose drawn text is gone from the RTL leave the table
(``draw.py drop``), and rows of the same unit and kind are drawn in their
place (``draw.py <unit> <count> <test> <files> --kind <kind>``). A row
whose line moved to a file split from the drawn one keeps its text and
names the new file. A row whose logic moved under new names is placed on
the line that now does its job, with the same fault (M20).

A survivor without a killing test or a proof may be waived, two at most,
each with its reason in ``dv/mutants/waived.tsv``. Every other survivor
fails ``make mutants``, including those listed with their reasons in
``dv/mutants/known_survivors.tsv``. M12 is waived because its
changed reset value is overwritten before it can matter. M21 is waived
because the specification gives only the one-eighth floor of the host
share and the mutant only delays a waiting host write's first beat of
credit by one engine beat. Its share stayed above one eighth in every
``host_write_share`` run, which uses 256-B writes. A saturated port with
64-B host writes has not been measured for either design.

Checks outside CI
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Reason
   * - ``make test-full``
     - Every line of the test list, with the ``intmove`` build at full
       size, which takes about ten minutes of CPU to build. CI runs past its
       aim without it
   * - ``make model``
     - The Murphi models run outside CI by rule
   * - ``make formal-engine``
     - The engine harness does not reach the depth of a complete command
       within the time of CI (see Formal proofs)
   * - ``make synth``
     - Synthesis and timing are release checks
