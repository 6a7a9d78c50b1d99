Microarchitecture
=================

This document describes the units inside ``mpim_top`` and the contracts
between them. What is seen at the block's ports and registers is specified
in ``interface.rst``. Shared types, encodings and the lookup latency are
defined in ``rtl/mpim_pkg.sv``.

Unit boundaries
---------------

.. code-block:: text

                 host AXI (512)                       APB
                      |                                |
               +--------------+  descriptors   +-------------+
               | mpim_host_   |--------------->| mpim_       |<---> mpim_regs
               | port         |                | sequencer   |
               +--------------+                +-------------+
                 | pieces  ^                     | command table, head, tail,
                 v         |                     | release pointer
   +----------------------------+   +-----------+-----------+-------------+
   | mpim_vault_port x32        |<--| mpim_fetch| mpim_lanes| mpim_write- |
   | AR, R, AW, W, B per vault  |-->| walkers   | 8 slices  | back x32    |
   +----------------------------+   +-----------+-----------+-------------+
                 |                        |  alloc, fill  | lookup, read, write
             vault AXI (256) x32          v               v
                                    +-------------------------------+
                                    | mpim_opbuf: 32 banks x 4 RAMs |
                                    +-------------------------------+

Command table
-------------

The sequencer publishes its queue as ``seq_cmd_table`` (one ``cmd_info_t``
per entry) with three pointers: ``seq_head_ptr`` (oldest entry),
``seq_tail_ptr`` (first entry not yet visible) and ``seq_release_ptr`` (the
write-release frontier). Pointers count modulo twice the queue depth, so an
entry index is the pointer's low bits and a full queue is told from an
empty one. An entry is visible from the cycle in which the tail passes it
until the head passes it, and its contents do not change while it is
visible, except ``run``, which only falls (a command cancelled in flight).

The queue depth is a power of two. A unit compares the age of two entries
by their distance from the head. Every walker below keeps its own pointer,
starts at reset with it equal to the head, advances it in order and waits
while it equals the tail. An entry is freed only after it is data-complete,
and every walker has passed a data-complete entry, so a walker never sees a
freed entry.

A command with ``run`` low (any status other than OK at accept, and
cancelled commands) is skipped by every walker. A command of zero length
has no sectors and is skipped likewise.

Sectors and ports
-----------------

Sector ``i`` of an operand that starts at sector address ``S`` is read or
written through port ``(S + i) mod NumPorts``. With 32 ports and at most 64
sectors, each port carries at most two sectors of an operand, in rounds
``r = i / NumPorts``. A walker on port ``p`` visits sector
``i = r * NumPorts + ((p - S) mod NumPorts)`` for every round in which that
index is below the operand's sector count. The number of rounds is
``MaxSectors / NumPorts``.

For each command the slots are:

========== ======================================= ==========================
Opcode     Slots allocated                         Released by
========== ======================================= ==========================
COPY       A sector ``i`` in A's bank, none when   writeback of D sector ``i``
           source A is linked
FILL       D sector ``i`` in D's bank              writeback of D sector ``i``
lane op    A sector ``i`` in A's bank, or a result writeback of D sector ``i``
           slot there when source A is linked
lane op    B sector ``i`` in B's bank (vector B),  lanes, after reading it
           none when source B is linked
========== ======================================= ==========================

A lane result overwrites its A slot in place, so the writeback of D sector
``i`` reads the A slot of sector ``i``, wherever that bank is, except for
FILL, whose slot is in D's own bank. When source A of a lane operation is
linked, the A map entry names the result slot, which the link allocates in
the same bank, and the lanes read the producer's slot instead.

Fetch
-----

``mpim_fetch`` decodes every entry once into the fields that the walkers
use (sector count, first and B operand bases, fill scalar, source A's
producer and the offset and count of source B's producer). The entry class
(FILL, COPY, two vector sources, 64-bit elements) and the per-port work
mask, which is the operand's sector span rotated to its first port, are
registered. They load in the same cycle as the registered visibility,
because the sequencer writes an entry in the cycle its tail passes it and
the fields they come from do not change while the entry is visible, so a
walker never sees a visible entry with a stale mask. The fetch checker
asserts this.

Each port's walker keeps a todo bit per entry and picks, in every cycle,
the oldest entry that is todo, has ``run`` set and has work on its port,
searching from the registered head. The picked command's fields are
selected by the registered index. Operands A and B keep their places in
the current command, and a flag chooses which one a visit reads (lower
index first, A before B at one index, D for FILL). Visits are issued one
per cycle, so a command without work on the port, with ``run`` low or of
zero length costs no cycle. A walker holds the producer fields of both
sources of its current command, because either source can be linked.

A visit raises an allocation request only while the command's ``run`` is
set and its source wait is low (FILL ignores the wait), and only after
reserving an engine read tag and a place in the AR queue, or a place in the
FILL job queue. A port has 32 engine tags and takes a new one only while
fewer than ENGINE_READ_TAGS are held. A read leaves the AR queue for the
first time only while fewer reads than ENGINE_READ_TAGS are out at the
vault port, so a read whose tag was taken before the limit was lowered,
and which then waited for a slot, does not exceed the new limit. A read
already presented is not taken back. The request, ``use_reserve``
included, is held until accepted. If ``run`` has fallen when it is
accepted, no read is issued, the tag is freed and the slot is left for the
flush. ``use_reserve`` is set only when the walker's command is the oldest
command still allocating anywhere.

The read tags, the AR queue, the read data path to the buffer and the
per-entry counts of open sectors and read errors form the walker's read
side (``mpim_fetch_reads``). A tag is taken when the walker raises an
allocation request, and the read or FILL job starts when the buffer
accepts it.

Read data enters a two-beat skid buffer whose fill level drives
``fetch_vp_r_ready``, and each beat is written to its tag's slot through a
fill register that holds it until ``opbuf_fetch_fill_ready``. FILL pattern
beats use that register only when no read data waits. A read error is
recorded only while the command's ``run`` is set, with the lowest failing
sector index, operand A before B, in ``fetch_seq_read_err[e]``. A walker
keeps one error key per entry, all ones until a read fails, and a failing
read is compared only with the key of its own entry.
``fetch_seq_src_done[e]`` rises once no walker still has ``e`` to visit, no
allocation request of ``e`` waits, and every read and fill of ``e`` has been
accepted by the buffer.

Operand buffer
--------------

Each bank holds ``SlotsPerBank`` slots of one sector and is four
single-port RAMs of 64 rows of 256 bits behind ``mpim_ram_1rw``. Beat ``b``
of a slot sits at row ``{slot, b / 4}`` of sub-bank ``b mod 4``, and a slot
allocated for operand B uses sub-bank ``(b + 2) mod 4``. With A, B and the
destination congruent modulo 8 KiB, the A and B reads of one beat then land
on different sub-banks of one bank. Fills take the mapping from the slot.
A lane B read carries the mapping of the slot it reads (``shift`` in
``lane_read_key_t``), which the lookup answered as ``read_shift``. It is
set for a B slot and clear for a producer's result slot that source B
linked to. Every other lane or writeback access names a slot without the
B mapping.

Allocation. ``opbuf_fetch_alloc_ready[p]`` and ``opbuf_fetch_alloc_slot[p]``
are valid in the same cycle as the request and depend only on the bank's
registered free list and on ``use_reserve``. Without ``use_reserve`` a
request is granted only while more than ``SlotReserve`` slots are free. A
granted slot moves to FILLING with a use count of one and records
``(cmd, operand, round)`` in the bank's slot map. The map and the lookups
that read it are kept apart from the slot states (``mpim_opbuf_slot_map``).

Access ports. A bank has one fill port and one writeback-read port, and
takes the lane requests of all eight slices. Lane requests are never
refused. The lanes place them so that no two name one sub-bank in one
cycle (see Lanes), and the buffer registers them on their way in, decoded
per bank. Lane reader ``k`` (slice ``k``'s A read) and reader
``NumLaneSlices + k`` (its B read) always read beat ``k``, and writer ``k``
writes beat ``k``, so every lane request names a fixed sub-bank of its
bank: ``k mod 4`` for an A read or a result write and ``(k + 2) mod 4`` for
a B read. In the cycle after it leaves the lanes, a lane request holds its
sub-bank. The fill takes its sub-bank when no lane request has it.

The writeback port is reserved one cycle ahead. Each cycle the bank picks,
round-robin, one of the writeback requesters that name it and registers
that requester together with the sub-bank its read will name in the next
cycle, which is the sub-bank of its current beat, or of the following beat
when it is granted in the same cycle. In the next cycle the read is
granted when its requester still names that sub-bank and neither a lane
request nor the fill takes it. Lane requests and the fill head are
registered, so the writeback ready depends only on the request and on
registered state. A refused writeback read is reserved again, and because
lane accesses to one sector move one sub-bank per cycle it loses single
cycles (review rows AR1 and AR7).

============================ ==================================================
Request                      Ready
============================ ==================================================
lane read, result write      none, never refused
writeback read               same cycle, only for the requester reserved in
                             the previous cycle (round-robin among the
                             requesters valid then), only when its beat lies
                             in the sub-bank registered with the reservation,
                             and only when no lane request or fill takes that
                             sub-bank
writeback lookup             same cycle, only for the requester reserved in
                             the previous cycle
lane lookup                  always
fill                         from registered state, while the bank's
                             four-beat fill buffer has room
============================ ==================================================

Each bank keeps the data of the last lane read of each sub-bank in a
register, and lane reader ``k`` chooses among the 32 banks' registers of its
own sub-bank, so no reader selects among the 128 sub-banks. A B read of a
slot without the B mapping (a crossed read) reads sub-bank ``k mod 4`` and
its data is placed in the register of ``(k + 2) mod 4``, which B reader
``k`` selects, so a crossed read holds two sub-banks of its bank for one
cycle, one for the RAM access and one for the output register. The
writeback data of a bank has a register of its own.

A fill beat that is not taken stays valid and unchanged. Taken beats are
written in order as soon as no lane access holds their sub-bank. The fill
with ``last`` moves the slot to SOURCE_VALID, or to RESULT_READY when it
was allocated with ``ready_on_fill``. Writeback read data returns
``BufReadLatency`` (4) cycles after the grant, in request order per
requester. Lane read data returns ``LaneReadLatency`` (5) cycles after the
request, which is the request register and a buffer read. Lookups
answer ``LookupLatency`` (2) cycles after the grant with ``hit``, the slot
and its state. A lookup of an entry that is not yet allocated answers with
``hit`` low, and the requester asks again later. A read with
``release_use`` set ends that requester's use of the slot, and a slot whose
use count reaches zero is freed and its map entry cleared. Lane result
writes change only the data, and ``lanes_opbuf_result_ready`` moves a slot
from SOURCE_VALID to RESULT_READY after all eight result beats of its
sector were written.

Flush. ``seq_opbuf_flush`` frees every slot of the entry in every bank,
whatever its state and use count, one cycle after the pulse, and clears its
map entries. Buffered fill beats of those slots are dropped without a RAM
write. A lookup granted in the flush cycle already misses, and flushed or
released slots are free for allocation three cycles later.

When A, B and the destination are congruent modulo 8 KiB, a stream needs
no bubble. The A and B reads of one beat lie two sub-banks apart, and a
result write reaches its bank 15 cycles after the read of its beat, long
before the same bank is read again 32 sectors later.

Lanes
-----

``mpim_lanes`` walks the lane commands in order and their sectors in index
order, one sector per cycle. For each sector it looks up the A slot (and
the B slot for vector B) and waits until both answer ``read_ready``, which
for a slot of its own means SOURCE_VALID. The lookup walker reduces each
entry to the 12 bits it needs (wanted, last sector, bank base) before its
selection. The issue stage then hands the sector to slice 0, and slice
``k`` handles beat ``k`` one cycle after slice ``k - 1``.

After issue the timing is fixed and nothing stalls. Slice ``k`` requests
beat ``k`` of the A and B slots ``k`` cycles after issue, starts on the
data ``LaneReadLatency`` cycles later as it arrives, and presents the
result beat for the A slot ``LaneLatency`` (10) cycles after that. Lane
read requester ``k`` is slice ``k``'s A read and requester
``NumLaneSlices + k`` its B read. The B read of the last beat carries
``release_use``. Every operation has the same latency, so results leave in
order. Reads and result writes reach their sub-banks two cycles after they
leave the lanes, so a result write follows the read of its beat by
``WriteDistance`` = ``LaneReadLatency + LaneLatency`` = 15 cycles.

Issue check. The issue stage keeps the A bank, the B bank, whether a B
read was made and whether it was crossed for each sector issued in the
last 21 cycles, and inserts a bubble while the next sector would meet one
of them on a sub-bank. RAM accesses and output registers are checked
apart. An A read and a result write name sub-bank offset 0, and a B read
names offset 2 for its output register and for its RAM access, except a
crossed read, whose RAM access has offset 0. With the fixed slice timing,
two accesses of one kind by sectors issued ``j`` cycles apart can meet on
one sub-bank of a shared bank only at these distances:

================================== ==================== ==================
Accesses                           Sub-bank offsets     ``j``
================================== ==================== ==================
a read of each sector              equal                4
a read of each sector              two apart            2, 6
next read, earlier result write    equal                11, 15, 19
next read, earlier result write    two apart            9, 13, 17, 21
================================== ==================== ==================

A result write goes to the A slot's bank, so two result writes meet
exactly when the two A reads do. The result write of the next sector
comes at least ``WriteDistance`` cycles after its own reads, when every
read of an earlier sector has ended. Within a command consecutive sectors
lie in consecutive banks, so bubbles occur only at command boundaries
(review row AR7).

Shared slot. When source A and source B name the same slot of one bank,
the sector has no B reads. Slice ``k`` reads beat ``k`` once through its A
read and feeds it to both operands, and the A read of the last beat
carries ``release_use`` for source B's use (review row AR9). This happens
when both sources link to one producer sector.

Split sector. A crossed B read and the A read of the same sector in one
bank would need one sub-bank in the same cycle, which no bubble can
separate. This happens when a linked B is congruent with A modulo 8 KiB
and the two name different slots. The issue stage then sends the sector
as two entries one cycle apart. The first makes only the B reads,
``release_use`` included, and the second makes the A reads and carries
the sector through the slices, where each slice takes B from a register
that holds the beat read one cycle earlier. Entries one cycle apart never
meet on a sub-bank or an output register, because the distance is odd.
The issue check tests the B reads at the first entry and the A reads and
result writes at the second, so a split sector costs one issue cycle. The
lanes checker asserts that no two lane requests of one cycle name one
sub-bank or one output register.

Completion. A sector leaves the completion queue two cycles after slice
7's write request, when that write has reached the RAM, and the lanes then
raise ``lanes_opbuf_result_ready``. The sticky floating-point flags of a
sector are gathered along the slices as their writes pass.
``lanes_seq_flags`` carries the flags of a command once, after its last
sector. ``lanes_regs_active`` is high for one cycle per sector, when the
sector starts in slice 0. For a split sector that is its second entry.

The lanes skip entries with ``run`` low and start no new sector of an
entry whose ``run`` falls. ``lanes_seq_done_ptr`` is the oldest of the
sector at the head of the completion queue, the sector entering slice 0,
the dispatcher's position and any lookup still presented to the buffer,
as an absolute queue pointer. A position behind the head counts as the
head. The pointer is delayed by ``LookupLatency`` cycles, so the answer to
a lookup that was dropped has arrived before an entry is reported as
passed.

Writeback
---------

``mpim_writeback`` derives once per queue entry the fields that its walkers
need (destination, sector count, last-sector bytes, FILL or not, and the
bank offset of source A) and a mask of the ports that hold a D sector of
the entry. Each port's walker keeps a pending bit per entry, set when an
entry with ``run`` set and a sector on that port arrives, and picks the
oldest pending entry while it emits the sectors of the current one. A
command with no sector on the port, with ``run`` low or of zero length
therefore costs the port no cycle.

Sectors enter a window of four in command and index order
(``mpim_wb_window``). Their lookups go out oldest first and are repeated
until the slot is RESULT_READY. The oldest ready sector is read at once,
whether or not its command is released, and its reads follow the previous
sector's last read with no idle cycle. Only the AW waits for
``seq_release_ptr``. It is offered once all eight buffer reads of its
sector are granted and its entry is released, so W never waits for a beat
and a late release costs the port no read time. The last sector of a
command gets WSTRB only for bytes within the length. The sender offers one
buffer read at a time from a register and holds it until it is granted.

A slot use may be given back only by a command that can no longer stop,
because the flush of a stopped command frees its slots. The read of the
last beat therefore carries ``release_use`` only when the entry is already
released. A sector read earlier owes its release, and once its command is
released a second read of its last beat, whose data is dropped, gives the
use back. The walker counts each sector twice, for its write response and
for its slot release, so an entry is done only after both.

A sector whose command stops before its AW is skipped. No AW is sent, the
beats already read leave the W buffer unsent, and an AW behind the skipped
sector waits until they have, so that a burst never has a gap. The mark
that a sector's command stopped is kept even if the queue entry is reused.
Because a read request is held until granted, the writeback reports the
entries that have a sector being read or a request waiting
(``wb_seq_read_busy``), and the sequencer holds the slot flush of a stopped
entry until that bit is low.

The W buffer holds ``2 * BeatsPerSector + max(0, BufReadLatency - 8)``
beats, 16 at the current latency. Bursts leave back to back only if the
next sector's eight reads are all granted while the current burst still
holds its beats, and with room for two sectors those reads never wait for
the current burst to drain. At full size a 16 KiB command has two sectors
on each port, so both are read while its release is pending. They then
leave as two back-to-back bursts while the next command's first sector is
read into the space that the first burst frees. The buffer is flops
because it is written and read in the same cycle and the only 256-bit
macro has a single port.

Write responses return in order per port and are matched to entry and
sector through a 32-entry FIFO. ``wb_seq_write_done[e]`` is high when every
D sector of entry ``e`` on every port has its response, and an error
response sets ``wb_seq_write_err[e]`` with the lowest failing sector.

Source waits and forwarding
---------------------------

A source sector whose youngest earlier writer is a queued command is either
linked to that command's result in the buffer or read from memory after
that command is data-complete. The fetch walker chooses per sector, from a
producer that the sequencer records at accept.

The last accept stage compares each source range with the destination of
every visible entry, as the entries are in the cycle before the new entry
becomes visible. A source whose only running writer among them is one
entry that is not yet data-complete, and that meets no other pending
entry, records that entry in ``seq_src_producer[e][s]``. A running writer
that is already data-complete still counts, because when it is younger than
a live writer it holds the newer version of the sector, and a link to the
older result would copy stale data. Entries that stopped and are
data-complete wrote nothing and are left out. Any other overlap sets the
entry's row of the wait mask with the pending entries that meet the
source, and ``seq_src_wait`` then holds the whole command as before. Host
waits are also held on whole ranges. The ``valid`` bit is a register and
falls one cycle after the producer is first data-complete, while a column
of the wait mask falls in that cycle.

============== ==============================================================
Field          Meaning
============== ==============================================================
``valid``      the producer is live, cleared while it is data-complete
``entry``      the producer's queue entry
``offset``     producer sector index minus reader sector index
``sectors``    the producer's sector count
``whole``      its sector count less a partial last sector
``home``       the producer's result for a sector lies in that sector's bank
               (FILL, or source A congruent to D modulo ``NumPorts``
               sectors, 8 KiB at full size)
``fill``       the producer is a FILL, so its result is its D slot
============== ==============================================================

At source sector ``i`` the walker forms ``j = i + offset``. A sector with
no live producer, or with ``j`` outside the producer's destination, is
allocated and read at once. Source A of a COPY or of a lane operation, and
a vector source B, with ``j < whole`` and ``home`` set raise a link
request. Every other sector with ``j`` in range waits until the producer
is data-complete and then reads memory, and so does a refused link.

================================================ =============================
Source sector                                    Outcome
================================================ =============================
no live producer, or outside its destination     read at once
whole producer sector, ``home``                  link, or wait if refused
producer's partial last sector                   wait, then read memory
producer's result in another bank                wait, then read memory
two or more older writers, or a host wait        whole command waits
================================================ =============================

The lanes write a result over their A slot, so a linked source A of a lane
operation gets a result slot of its own. The slot table allocates it in the
cycle in which it grants the link, in the reader's bank, which is also the
producer's, without a fill and in SOURCE_VALID. It records the producer's
slot as the result slot's source, and the reader's A map entry names the
result slot. A lookup of that entry answers with the result slot and, as
``read_slot``, the producer's slot. The lanes take the sector once the
result slot is SOURCE_VALID and the producer's slot RESULT_READY (DR1),
read their A beats from the producer's slot without ``release_use``, and
write the result into the result slot. The result slot holds one use of its
source, which the slot table gives back one cycle after the result slot
becomes RESULT_READY. A flush of the reader kills the result slot and gives
the use back through its map entry, and a result and a flush in one cycle
give it back once. The writeback reads the result slot as any A slot.

A linked source B takes no slot. The reader's B map entry is marked linked
and names the producer's slot, as for a COPY. The lanes end every B use,
own slot or link, with the ``release_use`` of the last B read, or of the
last A read of a shared slot, and that read names the reader's B map key
(command and round) in ``lane_read_key_t``. The slot table clears that map
entry one cycle after the use is given back, so a later flush of the
reader gives back only the links that the lanes have not yet read. The
lanes read every sector of a command before the command can be flushed,
because the flush waits for ``lanes_seq_done_ptr``.

A linked sector counts as read for ``fetch_seq_src_done`` and for the
hazard filter. The reader's writeback waits for RESULT_READY like any COPY
(DR1). A read error of the producer holds the frontier at the producer and
cancels the reader, which then writes nothing.

A lookup answers with ``read_ready``, which the lanes use in place of the
state:

======================== ===================== ================================
Map entry                ``read_slot``          ``read_ready``
======================== ===================== ================================
own slot                 the slot              slot SOURCE_VALID
linked (COPY source A,   the producer's slot   slot RESULT_READY
source B)
result slot              the producer's slot   result slot SOURCE_VALID and
                                               producer's slot RESULT_READY
======================== ===================== ================================

The link request (``fetch_opbuf_link``) names the reader's map key
(command, A or B, round), the producer's (command, A or D for a FILL,
round) and ``result``, set for source A of a lane operation.
It is held until ``opbuf_fetch_link_done``, one cycle after the request.
The producer's map entry is read in the request cycle, when the request is
also registered, and in the next cycle, from that register, the link is
granted (``opbuf_fetch_link_ok``) only if the slot is allocated and still
carries the producer's key, no release, flush or departure of its owner
touches the slot in that cycle, the producer was not data-complete in the
cycle before, the slot has fewer than seven uses, and the bank has more
than ``SlotReserve`` free slots, the same test as an allocation without
``use_reserve``. A link with ``result`` is also refused while the walker
requests an allocation, which the walker never does while it links. A COPY
link takes no free slot and a lane link takes one while more than the
reserve is free, so links never reach the reserve, and the oldest command
still allocating keeps it. A granted link adds a use and marks the slot
linked. A COPY link and a B link write the reader's map entry with a
linked flag, a lookup of that entry answers with the producer's slot and
state, and the reader's read with ``release_use`` ends its use. A lane
operation's A link writes the reader's map entry with its result slot as
described above.

A flush of an owner frees its slots as before, except a linked slot, from
which it takes only the owner's use. A linked slot whose owner is flushed
or becomes data-complete drops its key, so a later flush or map clear of
that queue entry leaves it alone, and it is freed when its last link use
ends. A link granted in the cycle in which its producer becomes
data-complete is therefore safe, and the grant reads data-complete one
cycle late to keep it off the sequencer's path. A flush of a reader gives
back the use of each of its linked map entries, A and B, one cycle after
the flush. The map entries of a data-complete command are held clear.

Vault port
----------

``mpim_vault_port`` merges the host pieces, engine reads, engine writes and
records of one port onto its AXI master. Vault IDs are split as follows.

========================= ==============================================
ID                        User
========================= ==============================================
AR, ``ID[5] = 0``         engine read, ``ID[4:0]`` = engine tag
AR, ``ID[5] = 1``         host read piece, ``ID[4:0]`` = host read tag
AW ``0x00``               engine sector writes
AW ``0x01``               completion records
AW ``0x20`` to ``0x3F``   host write pieces, ``ID[4:0]`` = host write tag
========================= ==============================================

The port allows 32 reads outstanding, engine and host together, counted
from the AR handshake to the last R beat, and shows no AR while 32 are
outstanding. Host reads take their tags from a free list of 32. The
engine's own limit is ENGINE_READ_TAGS, which the fetch enforces. Host
reads win AR, except that the engine wins the next contested grant after
the host passed it, which gives the engine at least half of the grants.
AR arbitration, the outstanding count and the host read tags are in
``mpim_vault_port_ar``, and both host tag free lists are instances of
``mpim_vault_port_tags``.

Engine read data reaches the fetch through a two-entry skid buffer and is
taken with ``fetch_vp_r_ready``. RREADY falls for an engine beat only
while that skid buffer is full. Host read data is not buffered in the
port. A host beat passes straight to the host port with the piece ID
looked up from its tag and its beat number within the piece, counted per
tag, and RREADY for it is the host port's ready for the port, which comes
from a flop.

RREADY, BREADY, ARVALID and the readies toward the host port and the
sequencer are held low during reset by flops that reset low (the skid
buffer's room flop, the outstanding-count room flop and one open flop per
port), never by ``rst_ni`` in logic. They rise at the first clock edge
after reset.

Host write pieces pass a one-entry register slice before AW arbitration,
so the host port sees a registered ready. AW and W are registered. A grant
records the source and length in a two-entry order FIFO, and W always
serves its head, so W beats follow AW order. Grants go to a host piece
that is owed its beats, then to a record, then to an engine sector write,
then to any host piece. While a host piece waits, every six engine data
beats, read or write, owe the host one beat. Write responses are routed by
ID, in order within an ID.

Host port
---------

The host port is built from a read path (``mpim_host_read``), a write path
(``mpim_host_write``, with its accept stage and data buffer in
``mpim_host_write_accept`` and ``mpim_host_write_buffer``, its hold entries
``mpim_host_write_hold``, its W streamer ``mpim_host_write_stream`` and its
response merge ``mpim_host_write_rsp``), the return buffer
(``mpim_host_rbuf``, with its skid buffers and return RAMs in
``mpim_host_rbuf_store``) and the hazard filter (``mpim_host_hazard``).

Each read and pass-through write enters its ordering table at its
handshake and records its range as a 4 KiB page with a first and a last
sector, together with a mask of the host accesses and queue entries ahead
of it. In the next cycle its range is compared in parallel with the
destination of every earlier command (and, for a write, the sources) and
with the host accesses ahead of it. The result is kept as wait masks. A bit
clears when its command is data-complete, no longer runs, or (for sources)
has read or linked all its sources, when a host write has every piece
acknowledged, or when a host read has returned all its data. A read with
no hazard shows AR at the vault port two cycles after its handshake, and
the vault port grants it in that cycle when a host read tag is free.

A read with a wait leaves the issue stage one cycle after it enters, for
the hold entry of its read burst, and the next accepted read can enter the
issue stage in that cycle. Every read burst has a hold entry, so later reads that overlap
nothing pass any number of waiting reads. The entry keeps the read's wait
masks and the start beat and length it was accepted with, and its page
and first sector are taken from the hazard filter's range of the burst.
Held reads whose waits have cleared are picked round-robin, one per cycle,
into a register in front of the issue stage, and the read in that register
enters the issue stage ahead of newly accepted reads as soon as it is free.

Reads of one ID issue in arrival order, so a later read of the ID of a
held read also waits in its hold entry until every older read of its ID
has issued all its pieces. A later read could otherwise fill the return
buffer with data that cannot leave before the held read's data, which
would then find no room. Each read is linked for this to the youngest
older read of its ID that has pieces, and waits until that read has issued
its last piece. A read answered with SLVERR (an illegal burst or an
aperture read) has no pieces and is not linked, so a read behind it waits
for the reads ahead of it. The order of responses uses a second link per
read, to the youngest older read of its ID whatever its kind, and write
responses use the same table with every write treated as a burst without
pieces.

A write is accepted with its first W beat and its data goes to an eight-beat
buffer. A write outside the command aperture waits for room in that
buffer even when it is illegal and its data is dropped, so that AWREADY
and WREADY do not wait for the legality check. A write without a wait
issues its sector pieces from the write issue stage in address order. A write with a wait is walked there one
piece at a time. While it is walked, the write compares of the hazard
filter take the sector of the current piece in place of the accept head,
and only the hits that the whole write waits for are kept. A piece without
a hit is issued one cycle after its compare. A piece with a hit moves with
its data to one of four hold entries once the data ahead of it has left
the buffer, and it issues from there when its own waits clear. When the
last piece has been issued or moved, the next write or descriptor enters
the issue stage, so later writes and descriptors that overlap nothing held
pass the held pieces. The write's single B is returned when every piece
has its response, in order per ID. When all four hold entries are taken, a
piece that must wait stays in the issue stage and later writes and
descriptors wait behind it. Four entries hold a piece from each of four
waiting writes, or the owed sectors of a 1 KiB write. Each entry is one
sector of flops, so the bound is set by area. Later host accesses still
compare against the whole range of a waiting write, so an access that
meets only an already written piece waits for the whole write.

The write accept stage keeps the destination range of every descriptor
from its acceptance until it has been handed to the sequencer or refused
(at most three). ``host_seq_desc_open`` is a register that is high while
it keeps one, from the cycle after a descriptor's handshake. While
``regs_host_desc_hold`` is high, no write to the command aperture is
taken, whatever its strobes, so that the 64-byte strobe AND that tells a
descriptor from an error stays out of AWREADY and WREADY. The last
destination sector lies (length - 1) >> 8 sectors after the first, or 63
after it for a length above 16 KiB, which keeps one adder on the path from
the W beat. A read that follows such a descriptor
waits in its accept stage for the hand-off only when its range meets one
of those destinations, and otherwise leaves the accept stage at once,
because its hazard check then has nothing to find in the new command.

The host port keeps the command ranges of every descriptor it hands over
at the entry given by its own count of handed descriptors, so a command
that is not yet visible in the command table is still an earlier command
for the accesses behind it. One cycle after the handoff, the ranges are
compared with the host accesses ahead of the descriptor (a host write
against every operand, a host read against the destination), and
``host_seq_wait[e]`` is the OR of the matches that are still pending, so
it falls when those accesses complete.

The return buffer is a ring of 64-byte granules, one per host beat. A
piece takes its granules at the ring head in the cycle in which it is
loaded into the issue stage, when the next one to four granules there are
free, and its AR is offered only once it holds them. The piece ID is its
first granule. Because a read issues all its pieces before the next read
enters the issue stage, the granules of one burst are consecutive, and its
host beat ``k`` is granule ``k`` after its first. A granule is freed when
its host beat leaves. The head never passes a granule that is still held,
so the space in use runs from the oldest held granule to the head.

Host data from each vault port enters a two-entry skid buffer, whose ready
to the vault port is high while its second entry is empty and comes from a
flop. A beat's granule is its piece ID plus half its beat number. The
buffer is eight single-port RAMs of ``HostReturnGranules / 4`` rows,
addressed by the granule's low two bits and the half of the beat, so one
host beat is one row of two RAMs. Each RAM takes one skid head per cycle,
chosen round-robin, and writes it one cycle after the choice. A head leaves
its skid buffer when its write is granted or when it is sent to the host as
the upper half of a cut-through beat, so a port waits only on a bank
conflict and still moves one beat per cycle.

A burst whose first beat arrives while the return target waits takes the
target and cuts through. Its first host beat leaves one cycle after the
vault port takes its second vault beat, and an idle read with no hazard
gains three cycles. Other reads are written to the return RAM and
leave about five cycles after their second beat. A target whose next
granule is not complete, and has no half of it waiting at the port, gives
way to a burst whose next beat is in the buffer, or to one whose first
beat arrives, and keeps its place in the burst table. Bursts of different
IDs therefore interleave, a complete host beat never waits for the late
upper half of another ID's beat, and a burst waiting for ring space never
holds up the bursts whose granules it waits for. A write piece
is buffered whole before its AW is offered, so its W beats leave without a
gap.

=========================================== ======
Phase of a read with no hazard               Cycles
=========================================== ======
host AR handshake to vault AR valid          2
vault AR valid to handshake, tag free        0
vault R handshake to the host port's skid    0
second vault beat to host R valid            1
=========================================== ======

Granules are freed in the order in which bursts of different IDs leave, so
the head can stop at a granule that a read of the previous lap still holds
while a burst has already taken the granules before it. The next granule of
a burst can therefore still belong to another read. Each granule records
the burst whose piece issued on it, from that issue until the cycle after
its host beat leaves. The target launches a granule, cuts through to it or
marks it ready for its burst only while that burst owns it. To the
target, a granule of another burst holds no vault beats, and it does not keep the owner of that
granule from being chosen. A burst that gives up the target before its
next granule is its own is marked ready when the piece that takes that
granule issues.

The target keeps two flags beside its granule, so that a launch starts
from flops: whether its burst owns the granule, and whether both vault
beats of the granule are in the RAM. The fills and the piece issue that
reach the target granule update them, and every move of the target loads
them. For a launch with beats left, the owner and count of the following
granule are selected from the granule table and compared with the target
burst only after the select. A ready granule is full and owned, and the
granule of an arriving first beat is owned and not yet full. A waiting
burst owns its next granule unless it was parked before its piece took
that granule. The fill of that granule is loaded in the cycle after the
pick, and in that cycle the target neither reads the RAM nor gives way.
A launched granule is no longer busy from the next cycle, but its count,
owner and ready mark are cleared one cycle later, and it is left out of
the ready candidates until then.

Sequencer
---------

``mpim_sequencer`` accepts a descriptor in any cycle in which
``seq_host_desc_ready`` was high, and that signal is a register that
already counts the entries of the current cycle. The host port answers a
descriptor that arrives while it is low with SLVERR and drops it.
Validation, the region check and the context check form a pipeline behind
the tail, and an entry becomes visible six cycles after its handshake.

A descriptor is ordered against register writes at the host port's
handshake. ``seq_regs_unchecked`` is ``host_seq_desc_open`` ORed with a
register of ``host_seq_desc_open`` or a descriptor in the first three
accept stages, so it is high from the cycle after a descriptor's
handshake until one cycle after the descriptor leaves the third stage.
``mpim_regs`` sets ``regs_host_desc_hold`` at the end of the setup phase
of a write that the accept checks read, and holds PREADY low while
``seq_regs_unchecked`` is high, so the region compare two stages after
the hand-off, the context
check and cancel mode all see one register state per descriptor. A halt
clear therefore never meets a descriptor in the accept pipeline.
STATUS.BUSY is the OR of a non-zero queue count, ``host_seq_desc_open``
and a count of records handed to the vault ports whose acknowledgement has
not yet advanced the producer index.

The last accept stage compares the new command's source ranges (A when
read, B when a vector) with the destination range of every queue entry,
and compares the command one stage ahead, which is not yet in the table,
with its own copy. The hits on entries that are visible and not
data-complete become the entry's row of a wait mask. A column is cleared
while its entry is data-complete, so a reused entry never inherits a stale
bit. ``seq_src_wait[e]`` is the OR of row ``e`` and ``host_seq_wait[e]``.

The write-release frontier ``seq_release_ptr`` (``mpim_seq_release``)
stops at an entry that carries a fault and is not yet data-complete, at a
running entry whose reads are open or failed, and at a running entry whose
host wait is set. It moves past an entry four cycles after the last
blocking condition at or before that entry clears. Data-complete entries
are skipped, so a faulted entry waiting for ring room holds back only
records, which is safe because every entry after a fault up to the halt
clear is cancelled. A read error cancels every entry between the failing
entry and the tail three cycles later, and the failing entry keeps ``run``
until its reads are back.

An entry of non-zero length that was accepted with ``run`` set and whose
``run`` later falls owes one ``seq_opbuf_flush``. The flush is issued once
``fetch_seq_src_done[e]`` is set, ``lanes_seq_done_ptr`` has passed the
entry and ``wb_seq_read_busy[e]`` is low, lowest index first and one per
cycle, and the entry becomes
data-complete in the following cycle. ``seq_data_complete[e]`` is high for
an entry that has executed with every write acknowledged, that never ran,
or that has been drained in this way.

Records (``mpim_seq_record``) are loaded in order once their entry is
data-complete and the ring has room. An entry whose status is still OK at
load gets WRITE_ERROR when the writeback reports a write error. Only such
entries pass on their sticky flags, and every other status carries zero
flags. The write response of each record is kept per record tag with
its error bit, and the producer index advances over acknowledged records in
order. The write error event that feeds WRITE_ERRORS and
IRQ_STATUS.WRITE_ERROR is raised as the producer passes a record, once for
a WRITE_ERROR status and once for an error on the record's own write. A
record with both holds the producer for one more cycle so that the event
fires twice.
