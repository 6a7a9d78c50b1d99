Mansoura-PIM interface specification
====================================

Mansoura-PIM is a vector engine placed on the base die of an HBM4-class
stack. The host controller hands it decoded host traffic on a 512-bit AXI4
slave port. The engine passes ordinary host accesses through to 32 vault
controllers, each behind a 256-bit AXI4 master port, and executes commands
that the host writes as 64-byte descriptors into a command aperture.
Commands run strictly in order on operands held in a 256 KiB operand
buffer, and each command produces exactly one 32-byte completion record,
written in order to a ring in memory. Configuration and the region table
are on APB.

This document specifies what is seen at the ports and registers. The
internal organisation is described in ``microarchitecture.rst``.

Parameters and builds
---------------------

The block is delivered in two builds with identical ports.

================ ===================================================
Build            Top module and contents
================ ===================================================
full             ``mpim_full``: integer, move and floating-point lanes
integer-and-move ``mpim_intmove``: no floating-point hardware; FP opcodes
                 complete with status UNSUPPORTED
================ ===================================================

====================== ================ =========================================
Parameter              Default          Meaning
====================== ================ =========================================
``NumPorts``           32               vault ports, a power of two from 4 to 32
``QueueDepth``         32               command queue entries, a power of two
                                        from 4 to 32
``SlotsPerBank``       32               operand buffer sectors per bank
``EngineReadTags``     15               reset value of ENGINE_READ_TAGS
``SlotReserve``        6                slots per bank kept for the oldest command
``HostReturnGranules`` 256              64-byte granules of the host read return
                                        buffer, a power of two
``ApertureBase``       0xFF_FFFF_F000   command aperture, 4 KiB aligned
``FpEnable``           1                0 in the integer-and-move build
====================== ================ =========================================

Ports
-----

All ports belong to one clock domain. ``rst_ni`` is the reset of the block
and of every AXI and APB interface attached to it.

================== ===== =========================================
Port               Dir   Description
================== ===== =========================================
``clk_i``          in    clock, 575 MHz target
``rst_ni``         in    active-low reset, may be asserted
                         asynchronously and must be deasserted
                         synchronously to ``clk_i``
``irq_o``          out   level interrupt, see IRQ_STATUS
================== ===== =========================================

Host slave (prefix ``s_axi_``), AXI4 with 512-bit data, 40-bit address and
8-bit ID. The optional AXI signals (LOCK, CACHE, PROT, QOS, REGION, USER)
are not present.

============================================== ======= ===============
Signals                                        Dir     Widths
============================================== ======= ===============
``awid awaddr awlen awsize awburst``           in      8 40 8 3 2
``awvalid`` / ``awready``                      in/out  1 1
``wdata wstrb wlast wvalid`` / ``wready``      in/out  512 64 1 1 1
``bid bresp bvalid`` / ``bready``              out/in  8 2 1 1
``arid araddr arlen arsize arburst``           in      8 40 8 3 2
``arvalid`` / ``arready``                      in/out  1 1
``rid rdata rresp rlast rvalid`` / ``rready``  out/in  8 512 2 1 1 1
============================================== ======= ===============

Vault masters (prefix ``m_axi_``), AXI4 with 256-bit data, 40-bit address
and 6-bit ID. Every signal is a packed array indexed by port, for example
``m_axi_araddr[NumPorts-1:0][39:0]``. The signal set is the same as on the
host slave with the directions reversed.

APB4 slave: ``paddr`` (12), ``psel``, ``penable``, ``pwrite``, ``pwdata``
(32), ``pstrb`` (4) in, and ``pready``, ``prdata`` (32), ``pslverr`` out.

Addresses, sectors and ports
----------------------------

A sector is 256 bytes. The sector address is the byte address shifted right
by 8. Sector address bits ``[log2(NumPorts)-1:0]`` select the vault port,
so at 32 ports byte address bits [12:8] select the port and consecutive
sectors go to consecutive ports.

Host accesses
-------------

A legal pass-through burst is INCR, has AxSIZE 6 (64 bytes), starts on a
64-byte boundary and does not cross a 4 KiB boundary. Any other burst gets
SLVERR for the whole burst and makes no vault access: a write consumes all
of its W beats and gets one B with SLVERR, and a read gets ``len + 1``
beats of zero data with SLVERR.

A legal burst is split at sector boundaries into pieces. Each piece goes to
the vault port of its sector as one burst of 32-byte beats (AxSIZE 5,
INCR), with the lower half of each 512-bit beat first. Write strobes are
passed through unchanged. A host write gets one B, which is SLVERR if any
of its pieces got SLVERR or DECERR from the vault and OKAY otherwise. A
host read returns its data in address order. A beat carries SLVERR when
either of its two vault beats carried an error.

The host port accepts at most one AW and one AR per cycle. It accepts an
AW only together with the first W beat of that burst. Responses of one AXI
ID are returned in the order in which the bursts were accepted. Responses
of different IDs can come back in any order, and the beats of read bursts
with different IDs can interleave.

Read data returns through a buffer of ``HostReturnGranules`` granules of
64 bytes (256 granules, 16 KiB, by default). A sector piece of ``S`` bytes
holds ``S / 64`` granules from the cycle in which it is offered to its
vault port. Each granule is free again once its host beat has moved to the
three-beat R output queue, so up to three beats that wait for RREADY are
held beside the granules. Pieces take their granules in
the order in which they are issued, so a read longer than the buffer
streams through it. At most 128 read bursts are in flight. Reads of
``S`` bytes within one sector therefore reach at most
``min(64 * HostReturnGranules, 128 * S) / (L + 4)`` bytes per cycle at a
vault latency of ``L`` cycles, capped by the host port's 64 bytes per
cycle. At the default this is the full 64 bytes per cycle for 64-byte and
256-byte reads at ``L = 100``, and 32.3 and 64 bytes per cycle at
``L = 250``.
The ``passthrough`` test, with the default size and vault latency uniform
over 100 to 250 cycles, measures 33.4 bytes per cycle for 64-byte reads and
37.0 bytes per cycle for 256-byte reads.

Command aperture
----------------

The 4 KiB starting at ``ApertureBase`` is the command aperture. A write
there that is a single beat (AWLEN 0, INCR, AxSIZE 6, aligned) with all 64
strobes set delivers one descriptor, whatever its offset in the aperture.
The descriptor is accepted and answered OKAY when the command queue has a
free entry, and is otherwise dropped and answered SLVERR (a refusal, which
sets IRQ_STATUS.REFUSED and counts in REFUSED). Every other access to the
aperture gets SLVERR and has no effect, and a read there returns
``len + 1`` beats of zero data, as an illegal read does. The number of
free entries can be read in STATUS.FREE_ENTRIES.

Descriptor format
-----------------

A descriptor is 64 bytes in little-endian order. Bit 0 is bit 0 of byte 0,
which is ``wdata[0]`` of the aperture write. Reserved fields and the
address fields of operands that an opcode does not use are ignored.

=========== ============= ==================================================
Bits        Field         Description
=========== ============= ==================================================
7:0         OPCODE        operation, see below
11:8        TYPE          element type
14:12       COND          compare condition of CMPSEL
15          B_SCALAR      source B is the scalar, broadcast
19:16       CTX           context ID
31:20       reserved
47:32       SW_TAG        copied to the record
63:48       reserved
95:64       LENGTH        bytes, 0 to 16384, a multiple of the element size
127:96      reserved
191:128     SRC_A         byte address of source A, 256-byte aligned
255:192     SRC_B         byte address of source B, 256-byte aligned
319:256     DST           byte address of the destination, 256-byte aligned
383:320     SCALAR        64-bit scalar
511:384     reserved
=========== ============= ==================================================

Opcodes and operations
----------------------

All arithmetic is element-wise over LENGTH bytes. Element ``k`` of an
operand is at byte offset ``k * size``, little-endian.

====== ======== ========= ================================================
Code   Opcode   Types     Result element
====== ======== ========= ================================================
0x01   COPY     any       A
0x02   FILL     any       SCALAR at the element width
0x10   ADD      integer   A + B, wrapping
0x11   SUB      integer   A - B, wrapping
0x12   MIN      integer   smaller of A and B
0x13   MAX      integer   larger of A and B
0x14   AND      integer   A & B
0x15   OR       integer   A | B
0x16   XOR      integer   A ^ B
0x17   SLL      integer   A shifted left by B mod width
0x18   SRL      integer   A shifted right logically by B mod width
0x19   SRA      integer   A shifted right arithmetically by B mod width
0x1A   CMPSEL   integer   (A cond S) ? A : B, with S the scalar
0x20   FADD     FP        A + B
0x21   FSUB     FP        A - B
0x22   FMUL     FP        A * B
0x23   FMA      FP        A * S + B, one rounding, with S the scalar
====== ======== ========= ================================================

==== ====== ================================
Code Type   Element
==== ====== ================================
0    I32    32-bit two's complement
1    U32    32-bit unsigned
2    I64    64-bit two's complement
3    U64    64-bit unsigned
4    F32    IEEE 754 binary32
5    F64    IEEE 754 binary64
==== ====== ================================

The integer types are I32, U32, I64 and U64, and the FP types are F32 and
F64. MIN, MAX and the CMPSEL conditions compare as signed for I32 and I64
and as unsigned for U32 and U64. SRA shifts in copies of the element's top
bit for every integer type. The shift amount is the low 5 bits (32-bit
types) or 6 bits (64-bit types) of the B element. At the 32-bit width the
scalar is ``SCALAR[31:0]``.

==== ==== ===========
Code Cond True when
==== ==== ===========
0    EQ   A == S
1    NE   A != S
2    LT   A < S
3    LE   A <= S
4    GT   A > S
5    GE   A >= S
==== ==== ===========

With B_SCALAR set, every B element is the scalar at the element width.
B_SCALAR is allowed for ADD to SRA and for FADD, FSUB and FMUL.

Floating-point operations round to nearest even, keep subnormal inputs and
outputs, detect tininess after rounding, and return the canonical quiet
NaN (0x7FC00000, 0x7FF8000000000000) for every NaN result. Underflow is
raised for a tiny result that is also inexact. FMA raises invalid for
zero times infinity even when the addend is a quiet NaN. Each command
collects the sticky flags invalid, overflow, underflow and inexact over
the elements within LENGTH, and the record carries them for statuses OK
and WRITE_ERROR. They are zero for every other status.

Operands
--------

Source A is used by every opcode except FILL. Source B is used by the
integer and FP opcodes when B_SCALAR is clear. The destination is used by
every opcode. An operand covers the sectors from its address up to
``ceil(LENGTH / 256)`` sectors. The engine reads whole sectors but writes
only the bytes within LENGTH, so a partial last sector keeps its other
bytes. A command of zero length is a valid no-op that gets a record.

When the destination overlaps a source, every element is computed from
the source values that were in memory before the command, at any sector
offset between the two.

Accept-time checks and statuses
-------------------------------

A descriptor is INVALID when any of these holds:

* OPCODE is not in the table above;
* TYPE is not allowed for the opcode;
* COND is above 5 for CMPSEL;
* B_SCALAR is set for COPY, FILL, CMPSEL or FMA;
* LENGTH is above 16384 or not a multiple of the element size;
* a used operand address has bits [7:0] or [63:40] other than zero.

A valid FP descriptor is UNSUPPORTED in the integer-and-move build.

A command of non-zero length gets REGION_FAULT when one of its used
operands does not lie wholly inside one region that is valid, grants the
access (READ for sources, WRITE for the destination) and has the command's
context set in CTX_MASK. Region bounds are sector addresses, and LIMIT is
inclusive. Operands are checked in the order A, B, destination, and the
record names the first failing one. Its first bad sector is its start
sector when no granting region contains the start, and otherwise the
sector after the highest LIMIT among the granting regions that contain the
start.

The status given at accept is the first that applies in this list:
CANCELLED (see Faults), CONTEXT_DISABLED (CTX_ENABLE bit clear), INVALID,
UNSUPPORTED, REGION_FAULT, and otherwise the command executes.

===== ================= ===== ==================================================
Code  Status            Fault Meaning
===== ================= ===== ==================================================
0x0   OK                no    executed, every write acknowledged without error
0x1   WRITE_ERROR       no    executed, a destination write got an error
                              response; the record names the lowest failing
                              sector, whose contents are unpredictable
0x2   CANCELLED         no    accepted after a faulting command and before
                              HALTED was cleared; wrote nothing
0x3   CONTEXT_DISABLED  no    its context was disabled at accept; did nothing
0x8   INVALID           yes   bad descriptor field
0x9   UNSUPPORTED       yes   FP opcode in the integer-and-move build
0xA   REGION_FAULT      yes   an operand outside the regions granted to its
                              context
0xB   READ_ERROR        yes   a source read got an error response; the record
                              names the failing sector of lowest offset in its
                              operand, source A when A and B fail at the same
                              offset
===== ================= ===== ==================================================

Completion records
------------------

Each accepted descriptor gets exactly one record. Records of one ring
sector are written in acceptance order through its vault port, and records
of different ring sectors can be written in any order. A record is 32
bytes, written by one 32-byte vault write to
``RING_BASE * 256 + (n mod 2^RING_SIZE) * 32``, where ``n`` counts the
records issued since reset.

=========== =============== ============================================
Bits        Field           Description
=========== =============== ============================================
31:0        SEQ             acceptance number, 0 for the first after reset
47:32       SW_TAG          from the descriptor
51:48       CTX             from the descriptor
55:52       STATUS          status code
56          NX              inexact
57          UF              underflow
58          OF              overflow
59          NV              invalid
61:60       FAULT_OPERAND   0 A, 1 B, 2 destination, 3 none
63:62       reserved        zero
103:64      FAULT_ADDR      byte address of the named sector modulo 2^40,
                            zero if none
255:104     reserved        zero
=========== =============== ============================================

FAULT_OPERAND and FAULT_ADDR are set for REGION_FAULT, READ_ERROR and
WRITE_ERROR, and are 3 and zero for every other status.

A command is data-complete when it has executed and every one of its
destination writes has been acknowledged, or when it did not execute and
has no source read outstanding. Its record is written after it and every
older command are data-complete and when the ring has room, that is while
fewer than ``2^RING_SIZE`` records are issued but not consumed according to
RING_CONSUMER. RING_PRODUCER counts records whose write was acknowledged,
in order. Software reads records below RING_PRODUCER and then advances
RING_CONSUMER. A full ring delays records and the freeing of queue entries
only. It never delays the execution of commands that are already queued or
the release of host accesses.

Faults
------

A fault is taken when the faulting command is the oldest command that is
not data-complete. A faulting command writes nothing. Taking a fault sets
HALTED. Every command accepted after a faulting command, up to the APB
write that clears HALTED, is CANCELLED, whether it was accepted before or
after the fault was taken, so the set of cancelled commands depends only on
the arrival order of descriptors and of the clearing write. No write of a
cancelled command becomes visible. A write to CONTROL.HALT_CLEAR while
HALTED is clear has no effect. Context enables are not changed by a fault.

An error response to a read of a command that is already cancelled is
dropped and raises no fault.

A write error is not a fault. The command completes with WRITE_ERROR, the
error is counted and IRQ_STATUS.WRITE_ERROR is set, and younger commands
continue.

Ordering
--------

Host reads, host writes and commands take effect in the order in which the
host port accepts them, and the final memory image and every host read
return are those of that order applied one at a time. An AW and an AR
accepted in the same cycle are ordered write first. The rules below give
that result where host accesses and commands meet. Overlap is decided in
whole sectors, between host accesses as for command ranges.

=========================== ========================== ==========================================
Earlier                     Later                      Outcome
=========================== ========================== ==========================================
command destination         host read or write         host access waits until the command is
                                                       data-complete or a fault is taken at or
                                                       before it
command source              host write                 host write waits until the command has
                                                       read the sector
host write                  command source or dest.    command reads and writes of the range
                                                       wait for the host write's response
host read                   command destination        command writes to the range wait for the
                                                       host read's data
host write                  host read or write         later access waits for the write's
                                                       response
host read                   host write                 write waits for the read's data
command destination         younger command source     younger reads the older command's result
command source              younger command dest.      younger writes after every older read
command destination         younger command dest.      vault applies them in command order
=========================== ========================== ==========================================

Host accesses that overlap nothing pending are not delayed by a waiting
host access. A later command is also not delayed by a waiting host access,
and its own reads and writes obey the rules above for that access. A
waiting host write holds only the sector pieces that meet a pending access
or an owed sector, and up to four such pieces are held at a time. While
four are held, another write piece that must wait delays the host writes
and descriptors behind it, and the reads that follow such a descriptor,
until a held piece issues.

The following orders are free, and a test must accept either outcome:

* A host read of a completion-ring slot returns, whole, either the slot's
  contents when the read is accepted or any record that the engine writes
  to that slot before the read's data returns. Record writes are not
  ordered against host reads outstanding at the vault, so a read still
  outstanding when software advances RING_CONSUMER can return a record of
  a later lap. A record is never written while its slot's previous record
  is unconsumed.
* A command whose range overlaps the ring reads or writes unpredictable
  data in the ring, but never hangs the engine.
* The order between an APB write and host traffic is that of the cycle in
  which each takes effect.
* A source sector whose youngest earlier writer is a queued command is
  either read from the vault or taken from that command's result (see
  Forwarding). An error response injected on such a sector may therefore
  be seen or not.

Forwarding
----------

A source sector of a command R is taken from the result of an older command
P in the operand buffer, and R issues no vault read for it, when all of the
following hold:

* The source is source A or a vector source B of an integer or
  floating-point operation, or source A of a COPY.
* When R is accepted, P is still in the command queue, has not been
  cancelled or faulted, is not data-complete, and is the only command in
  the queue with a non-zero LENGTH whose destination range overlaps R's
  source range, apart from commands that have not run (an accept-time
  fault, CONTEXT_DISABLED or CANCELLED) and are already data-complete. No
  host write that R must wait for overlaps R's operands.
* P writes the whole sector, that is, the sector is not a partial last
  sector of P's destination.
* When R's fetch reaches the sector, P is not yet data-complete and its
  result for the sector is still in the buffer.
* The link is within the use limit and the link cap described below.

P's result may lie in any bank, and the link is made wherever it lies. A
source sector that is refused, and every other source sector whose youngest
earlier writer is a queued command, waits until that command is
data-complete and is then read from the vault. R's result is the same
either way.

The bank that holds P's result for destination sector ``j`` depends on how
P obtained it.

========================================= ==================================
Producer P                                Bank of P's result for sector ``j``
========================================= ==================================
FILL                                      port of destination sector ``j``
COPY, source read from the vault          port of source sector ``j``
COPY, source linked                       bank of the slot it linked to
lane operation, A read from the vault     port of source A sector ``j``
lane operation, A linked                  port of destination sector ``j``
========================================= ==================================

Each link adds one use to P's result slot. Sources A and B of one command
that name the same sector add one use each. A link is refused when the slot
already holds six link uses, which is the use limit. R gives every use back
under its own identity. A lane operation gives a use back once the lanes
have read the sector, and the lanes read operands in command order. A COPY
gives its use back once its writes are released and it has read the
sector. When R is cancelled or faults, its flush gives back exactly the uses
that R still holds, so no slot stays held for R after R is data-complete.

Each bank counts the slots that it holds for commands younger than the
oldest command still allocating, together with the link uses of its own
slots taken by such commands, whichever port the reader's sector lies on. A
link is refused when it would raise this count in the bank that holds P's
result above ``SlotsPerBank - SlotReserve`` (26), so links never take a
bank's reserve. A test always meets the cap when, in every bank, it keeps
below 26 the sum of one for every source sector read from the vault, every
FILL destination sector, every result sector of a lane operation whose
source A is linked, and every link use.

A test can keep P short of data-complete, with its result in the buffer, by
holding at the vault a source read of P or of an older command, because P's
writes are then not released. Holding only P's write responses keeps P
short of data-complete, but its result can leave the buffer once P's writes
have read it.

Model-checked ordering
----------------------

The ordering rules above are checked by a Murphi model of the messages
(``dv/murphi/mpim_order.m``, run by ``make model``). It has two sectors and
four arrivals drawn from host reads, host writes, single-sector copies
that may meet a read error, and HALT_CLEAR, with vault requests served in
any order except that engine writes to one sector keep command order. It
checks every host read against arrival order, the final image, that no
cancelled command writes, that no response reaches a state that does not
expect it, and deadlock. It leaves out partial sectors, lane operations,
buffer capacity, the ring and multi-sector commands, which the pipeline
model and the simulations cover. Three counterexamples came up while it
was written, and each is now a rule of this document and a test in the
test plan. A read error of an already cancelled command raised a second
fault that could never be taken, which deadlocked. A forwarded source
missed an error placed on its sector, so such errors are placed only on
sectors that no queued command writes. A younger command's write to a
sector overtook an older one when writes were allowed to leave out of
command order. With the host-write condition of the link rule removed
(case R3 of the design review), the model fails on the final image.

A second Murphi model (``dv/murphi/mpim_pipe.m``) runs the fetch walkers,
the slot table with its states, use counts, keys and link marks, the
reserve, the link cap, the lanes, the writeback walkers and the frontier
one clock cycle per rule, with vault reads returning and writes
acknowledged in any cycle. It has two ports, three slots per bank with a
reserve of one, a queue of three entries, three commands per run over four
sectors, and one read tag and one outstanding write per port. A run starts
with a COPY of two sectors, whose second read can hold the frontier, and
goes on with COPY commands and lane operations of one sector, with a vector
source B. The first COPY reads sectors 0 and 1 and writes sectors 2 and 3,
and no later command writes a sector that it reads itself. The lanes read
the operands of a sector in one cycle and write its result in the next.
This is the smallest size at which a lane operation meets two live
producers, one for A and one for B, while its bank is down to the reserve.

Each source records a producer at accept when its only queued writer is one
live older command, and any other live overlap holds the whole command.
Source A of a COPY and sources A and B of a lane operation link to the
producer's result slot in whichever bank it lies, with the check and the
use taken in one step in that bank. A link names the producer's result
slot, which is the producer's fresh slot when its own source A was linked,
and the slot that a COPY linked to until the COPY's writeback has read it.
The link is refused if a writeback read or a lane read ends a use of that
slot in the same cycle, if the producer was data-complete in the cycle
before, or at the link cap of the bank that holds the slot, and a refused
reader waits until the producer is data-complete and then reads memory.
Every use is held under its reader's identity (command, sector index and
operand), and the lanes and the writeback give back exactly the use they
end. In script 7 the reads of the second command get an error response,
which stops it and every later command. A stopped command issues no more
reads or links, the frontier stops at it and the lanes skip it, and once
its reads are back and the lanes are past it, its flush gives back every
use that it still records, which the same-cycle refusal of a link also
sees. The visit after a link of a lane operation's source A allocates a
fresh result slot in the same bank, under the test of any allocation: more
free slots than the reserve, or any free slot for the oldest command still
allocating. The lanes read a linked source once its slot is result-ready,
which ends the reader's use of it, and write the result into the fresh
slot, from which the writeback writes D. A linked B takes no slot. A linked
slot whose owner is data-complete drops its key and is freed when its last
use ends.

The model checks slot states, that every use count equals the uses that
readers and owners record as held and that a slot is freed exactly when its
last use ends, that the lanes and every COPY read the version that arrival
order gives, that every lane result written to D is the command's own, the
final image, and that the engine never stops while work is left and the
vault owes nothing, and that every slot is free at the end of a run. With
the built link cap (more free slots than the reserve) a fresh slot
requested right after its link always finds more free slots than the
reserve, and the model asserts this.

It leaves out FILL, scalar B, host accesses, partial sectors, the
completion ring, the use-count limit, lane operations of more than one
sector, more than one sector of a command per bank, the sub-bank placement
of B slots and the latencies of the RTL beyond one lanes stage. To keep
``make model`` within five minutes, the default run also leaves out a first
COPY that writes other sectors than 2 and 3, a COPY onto its own source,
and a lane operation whose destination is its own A or B sector or whose A
and B are one sector. A command that overwrites its own source is left to
the simulations (``overlap_offset`` and ``random_overlap``). The scripted
runs keep their own commands. The constants ``CapRule``, ``ProducerRule``,
``LaneLinks``, ``FreshRule``, ``FreshOrder``, ``FreshBank``,
``RefuseRule``, ``ReadyRule``, ``LinkBank``, ``RefuseBank``, ``CapBank``,
``UseRule`` and ``FlushRule`` select the rules, and ``Script`` selects a
fixed set of commands. Faults run in script 7 only, so the default run
leaves them out.

=============== ============================================= ======================
Script          Commands                                      Rule changed, outcome
=============== ============================================= ======================
1 (4 commands)  a COPY links to a result that a younger,      ``ProducerRule = 0``,
                data-complete writer has since overwritten    COPY writes a stale
                                                              version
2               a lane B link and a younger COPY link meet    ``RefuseRule = 0``,
                on a slot whose owner's writeback read is     use count differs
                done                                          from its holders
3               a lane operation links A and B to two         ``CapRule = 0``,
                producers that fill its bank to the reserve   ``FreshOrder = 1``,
                                                              ``FreshRule = 0``,
                                                              engine stuck
4               a lane operation links A to the in-place      ``ReadyRule = 0``,
                result of the lane operation ahead of it      lanes read a wrong A
                                                              version
5               script 2 with the producer's slot in bank 1,  ``RefuseBank = 0``,
                so both links are taken across banks          use count differs
                                                              from its holders
6 (5 commands,  two producers hold both slots of bank 0, a    ``CapBank = 0``,
2 slots per     COPY of a port-0 sector waits for one as the  engine stuck
bank)           oldest command still allocating, and two
                COPYs on port 1 read the producers'
                destinations
7 (4 slots per  a lane operation links A and B to the two     ``UseRule = 0``,
bank)           results of a COPY, in banks 0 and 1, behind   use count differs
                a COPY whose read gets an error response      from its holders
7               the same                                      ``FlushRule = 0``,
                                                              use count differs
                                                              from its holders
=============== ============================================= ======================

``make model-pipe-scripts`` runs every script with the built rules and with
the changed rules of the table, and fails unless each changed run gives its
error. With the built rules every script ends without a data error or a
stuck engine, and reports only covers that its commands cannot reach. In
script 2 the lanes end the last use of the producer's slot while the COPY
link is checked, so a refusal that looks only at writeback reads lets the
slot be freed under the new link. In script 3 a fresh slot requested after
the link of B, with no link cap, waits for a slot above the reserve while
the reader's own links hold the producer slots. It passes when the oldest
command still allocating may take the reserve for its fresh slot
(``FreshRule = 1``), and also when every fresh slot may (``FreshRule = 2``),
because the fresh slot is allocated in the walker's own bank. The fresh
slot in the destination's bank (``FreshBank = 1``) was run on script 3 only
and passes it with every fresh rule. Script 4 is case DR1 of the design
review with a lane reader. In script 5 a refusal that looks for releases
in the walker's own bank misses the lanes' release in the bank that holds
the slot. Script 6 is case AR5 of the design review at two slots per bank:
with the cap tested in the walker's bank, the two COPYs link into bank 0,
their uses outlive the producers, and the waiting COPY never gets a slot.
In script 7 a B use given back by the lanes by slot alone, or a flush that
drops its link records without giving the uses back, leaves the slot's
count above the uses that are recorded as held.

The default run explores 355,456 states with no error and reaches every
cover. ``make model`` runs each model on two threads (``MURPHI_THREADS``).
On a shared eight-core host under a load of about 25, the pipeline model
took 60 s and the message model 20 s, and the whole target 117 s with
compilation. ``make model-pipe-scripts`` took 489 s. Before the cut, the
default run explored 4,454,999 states and took 680 s on two threads of the
same host under a load of about 18, before links across banks were added.

Vault side
----------

Every engine read and every engine write is one sector, an 8-beat INCR
burst of 32-byte beats at a sector address. Completion records are single
32-byte writes. Host pieces are bursts of 2 to 8 beats inside one sector.
Each vault port has at most 32 reads outstanding. The engine holds at
most ENGINE_READ_TAGS of them (1 to 32, reset value ``EngineReadTags``),
and host reads use the tags that the engine does not hold. Lowering
ENGINE_READ_TAGS below the number of engine reads outstanding only stops
new engine reads, including reads whose tag was taken before the write and
that have not yet been presented on AR. A read already presented on AR
when the new value takes effect is not withdrawn, and one engine read per
port that was then waiting for a free tag or behind a host piece may still
be presented later. A new value applies to
engine reads first presented on AR from the third cycle after the APB
write completes. With ENGINE_READ_TAGS at 32, the engine can hold all 32
tags of a port, host reads then wait for a tag, and the host targets below
do not apply. Read responses of different IDs may return in
any order and interleaved. Write responses are expected in order within an
ID.

================= =====================================================
ID                Use
================= =====================================================
ARID 0x00..0x1F   engine sector read, ID = engine tag
ARID 0x20..0x3F   host read piece
AWID 0x00         engine sector write
AWID 0x01         completion record
AWID 0x20..0x3F   host write piece
================= =====================================================

An error response (SLVERR or DECERR) to an engine read makes the command
fault with READ_ERROR, and to an engine write gives WRITE_ERROR. An error
to a record write is counted in WRITE_ERRORS, sets IRQ_STATUS.WRITE_ERROR,
and the record still counts as written.

Reset
-----

While ``rst_ni`` is low, no port accepts a transfer and every VALID and
READY output is low. Transactions outstanding when reset is asserted, such
as 32 reads on every vault port, are abandoned by both sides, and the AXI
and APB peers are reset together with the block. After reset every queue,
tag and slot is free, the registers hold their reset values, and the block
accepts a transfer in the first cycle after ``rst_ni`` rises. Every AXI
READY output rises at the first clock edge after ``rst_ni`` rises (the host
port's AWREADY and WREADY together, while AWVALID and WVALID are both
high), which is the earliest edge at which AXI lets a peer drive its first
VALID.

At the default sizes a vault port holds at most 30 engine reads, because a
bank grants younger commands 26 slots and the oldest command needs at most
four on one port. Thirty-two reads on every port at once therefore need
ENGINE_READ_TAGS at 32 and two host pieces on every port, which is 64
pieces and fits the default return buffer for pieces of up to 256 bytes.

Registers
---------

The registers are 32 bits wide at word addresses. An access to an
unmapped or unaligned address, or a write with PSTRB other than 0xF, gets
PSLVERR and changes nothing. A write to a read-only register is ignored
without an error. Reserved bits read as zero. A read returns the value
that the register holds in the cycle of its setup phase. PREADY is high in
every access phase, except for the writes held for descriptor ordering
(see the end of this section).

======= ================= ====== ========================= ===========================================
Offset  Name              Access Reset                     Fields
======= ================= ====== ========================= ===========================================
0x000   ID                RO     0x4D50494D                identification
0x004   BUILD             RO     build                     [7:0] version 1, [8] FP_ENABLE, [23:16]
                                                           ports, [31:24] queue depth
0x008   STATUS            RO     FREE_ENTRIES = QueueDepth [0] HALTED, [1] BUSY, [13:8] FREE_ENTRIES
0x00C   CONTROL           WO     0                         [0] HALT_CLEAR, [1] COUNTER_CLEAR, reads 0
0x010   CTX_ENABLE        RW     0                         [15:0] one enable per context
0x014   ENGINE_READ_TAGS  RW     15                        [5:0] engine reads outstanding per vault
                                                           port, 1 to 32; another value gets
                                                           PSLVERR
0x020   RING_BASE         RW     0                         ring base address bits [39:8]
0x024   RING_SIZE         RW     4                         [4:0] log2 of the record count, 0 to 16,
                                                           a larger value gets PSLVERR
0x028   RING_PRODUCER     RO     0                         records written and acknowledged
0x02C   RING_CONSUMER     RW     0                         records consumed by software
0x030   IRQ_STATUS        RW1C   0                         [0] COMPLETION, [1] FAULT, [2] WRITE_ERROR,
                                                           [3] REFUSED
0x034   IRQ_ENABLE        RW     0                         [3:0], same bits as IRQ_STATUS
0x040   counters          RO     0                         64-bit counters, see below
0x400   region table      RW     0                         64 entries of 16 bytes, see below
======= ================= ====== ========================= ===========================================

``irq_o`` is the OR of IRQ_STATUS bits whose IRQ_ENABLE bit is set. BUSY is
set while any command is queued or being accepted. A descriptor counts from
the cycle after its AW handshake, and a command until RING_PRODUCER has
counted its record. IRQ_STATUS.COMPLETION is set when RING_PRODUCER
advances. RING_PRODUCER and RING_CONSUMER count
without wrapping at the ring size. RING_BASE and RING_SIZE may be written
only while every accepted descriptor's record is acknowledged, and
RING_CONSUMER may only advance, up to RING_PRODUCER.

Each counter is 64 bits, with its low word at the offset in the table and
its high word 4 bytes above. Reading the low word captures the high word,
and the next read of the high word returns the captured value, so a low
then high read is consistent. CONTROL.COUNTER_CLEAR zeroes every counter.

====== ===================== ===========================================
Offset Counter               Counts
====== ===================== ===========================================
0x040  BUSY_CYCLES           cycles with STATUS.BUSY set
0x048  LANES_ACTIVE          cycles in which a sector enters the lanes,
                             one cycle per sector computed
0x050  FETCH_TAG_STALL       cycles in which a fetch waits for a read tag
0x058  FETCH_SLOT_STALL      cycles in which a fetch waits for a slot
0x060  LANES_OPERAND_WAIT    cycles in which the lanes wait for operands
0x068  WB_STALL              cycles in which the writeback holds a sector
                             whose data it has read, waiting for its
                             release or for the vault port to take its AW
                             or W beat
0x070  RING_WAIT             cycles in which a record waits for ring room
0x078  HOST_HELD_CYCLES      cycles with a host access held by a hazard
0x080  COMMANDS_COMPLETED    records written
0x088  FAULTS                faults taken
0x090  CANCELLED             CANCELLED records
0x098  REFUSED               refused descriptors
0x0A0  WRITE_ERRORS          WRITE_ERROR records and errors to record
                             writes
0x0A8  HOST_HELD             host accesses held by a hazard
====== ===================== ===========================================

An AW that the vault port holds in its output register while AWREADY is
low is not counted in WB_STALL.

Region entry ``n`` is at ``0x400 + 16 * n``.

====== ======= =============================================================
Offset Name    Fields
====== ======= =============================================================
+0x0   BASE    first sector of the region (address bits [39:8])
+0x4   LIMIT   last sector of the region, inclusive
+0x8   CTRL    [0] VALID, [1] READ, [2] WRITE, [31:16] CTX_MASK
+0xC   -       reads 0, writes ignored
====== ======= =============================================================

Region and enable changes apply to descriptors accepted after the APB
write completes. Commands already accepted keep their status.

A write to CONTROL with HALT_CLEAR set, to CTX_ENABLE or to the region
table is held with PREADY low until every descriptor accepted up to the
cycle of its setup phase has passed the accept-time checks. From the cycle
after the setup phase until the write completes, AWREADY and WREADY stay
low for every write to the command aperture, descriptor or not. A
descriptor accepted in or before the setup phase is therefore checked
under the old register state, and one accepted after the write completes
under the new one. When no host write is ahead of those descriptors in the
host port, the write has at most eight wait states, and six when a single
descriptor is accepted in the setup phase. A descriptor that waits behind
a host write in the host port (see Ordering) extends the hold by its wait,
which lasts as long as the write pieces held ahead of it. Such a write
that gets PSLVERR, and every other access, is not held.

Performance targets
-------------------

======================================= ========= =========================================
Target                                  Figure    Measurement
======================================= ========= =========================================
Lanes active                            >= 90%    LANES_ACTIVE over the cycles from the first
                                                  operand beat into the lanes to the last
                                                  result beat out, on 24 queued 16 KiB F32
                                                  adds, vault latency uniform over 100 to 250
                                                  cycles, also with 8 KiB aligned operands
Vault data-beat slots carrying data     >= 85%    R and W data beats over all ports divided by
                                                  32 times the cycles from the first read beat
                                                  to the last beat of a sector write, on a
                                                  stream of 16 KiB copies with the ring on a
                                                  data port
Added latency of a host read            <= 4      the cycles that the block adds before the
with no hazard                          cycles    first R beat, defined below, idle and
                                                  under full engine load
Host share of a vault port              >= 1/8    host data beats over all data beats on a
                                                  port, under full engine load, with host
                                                  reads and writes of 64 B and of 256 B
======================================= ========= =========================================

Full engine load is a stream of 16 KiB copies queued without a break. The
copy target is measured at vault latency uniform over 100 to 250 cycles,
and the host targets hold at any vault latency up to 256 cycles.

The added latency of a host read is the sum of three terms, taken on the
vault port of the sector piece that carries the read's first beat. The
first 512-bit beat needs beats 0 and 1 of that piece, so beat 1 is the last
needed beat.

* Request: the cycles from the host AR handshake to the first cycle of
  ARVALID for the piece.
* Back-pressure: every cycle in which the port holds RREADY low while the
  vault presents RVALID, after the piece's AR handshake and before the vault
  first presents the last needed beat. The beat that waits can belong to any
  transaction, engine reads included.
* Response: the cycles from the first cycle in which the vault presents the
  last needed beat to the first cycle of host RVALID for the read.

Cycles in which RREADY is low on the last needed beat itself fall in the
response term only, so no cycle is counted twice. Cycles in which the vault
returns other beats between beats 0 and 1 with RREADY high are the vault's
own latency and are not counted.

The lane window is bounded at the ports by the first R beat of the first
command's later operand sector and the last W beat of an engine sector
write, which contain the first operand beat into the lanes and the last
result beat out. The completion record of the last command follows its
write responses, so it lies outside both windows. The tests also print each
figure with the window running to that record.
