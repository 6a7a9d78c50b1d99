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

The status column says whether a test exists and passes in the suite. The
current state of each is in the README's known-issues list.

Main path
---------

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Status
   * - read error repeat
     - 16 commands in a row that fault on a read error, then more commands
     - ``read_error_repeat`` is a known issue (hang)
   * - host pass-through
     - Random legal host reads and writes, illegal bursts with SLVERR, per-ID order
     - ``host_disjoint`` and ``host_illegal`` pass, ``host_rw`` is a known issue
   * - copy and fill
     - COPY and FILL of every length class, partial last sectors, zero length
     - ``copy``, ``fill``, ``partial``, ``zero_length`` pass
   * - integer ops
     - Every integer opcode and type, vector and scalar B, every CMPSEL condition
     - ``int_ops``, ``cmpsel`` pass
   * - accept checks
     - Each INVALID rule, UNSUPPORTED, CONTEXT_DISABLED, REGION_FAULT with the first bad sector rule
     - ``invalid``, ``region_fault``, ``ctx_disabled``, ``fp_ops`` (integer-and-move) pass
   * - cancel and halt clear
     - Commands after a fault are CANCELLED until HALT_CLEAR, then run
     - ``cancel``, ``cancel_read_error``, ``vault_errors`` pass
   * - queue full
     - Descriptors beyond the queue are refused with SLVERR and counted
     - ``queue_full`` passes
   * - ring full
     - Small ring, records wait for RING_CONSUMER, execution continues
     - ``ring_full`` passes
   * - aligned operands
     - A, B and destination congruent modulo 8 KiB (DR11)
     - ``aligned_8k`` passes
   * - long stream
     - More commands than queue entries, random lengths and opcodes
     - ``stream`` and ``random_mix`` with ``+HOST_DISJOINT`` pass
   * - copy stream with ring
     - 16 KiB copies with the ring on a port that carries data (DR10)
     - ``copy_ring`` passes
   * - reset under traffic
     - Reset with reads outstanding on every port, then a descriptor and a host read in the first cycle after reset
     - ``reset_traffic`` with ``+HOST_DISJOINT`` passes, but fewer than 32 reads are outstanding per port at the reset
   * - random initial state
     - The suite's main tests run from random flop and memory contents
     - every top-level and unit test runs from random flop state

Ordering, forwarding and faults
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - What it checks
     - Status
   * - overlap at offset
     - Destination overlapping a source at a non-zero sector offset, both directions
     - not built
   * - error after forward
     - Vault error on a sector already forwarded to a younger command
     - not built
   * - host write before fetch
     - Host write to a source sector after the doorbell and before the fetch
     - not built
   * - starved oldest
     - Full buffer starving the oldest command (DR5, R4)
     - not built
   * - dependent chains
     - Lane op to lane op, lane op to COPY, COPY to lane op under random latency (DR1)
     - not built
   * - partial producer
     - Partial producers followed by whole-sector readers (DR2)
     - not built
   * - stale column
     - More commands than entries with a buffer-limited walker (DR3), and the R1 sequence
     - not built
   * - forward after completion
     - The DR4 sequence
     - not built
   * - ring full with fault
     - Ring full, fault and a held host access, then ring service (DR6)
     - not built
   * - accept fault then writer
     - Each accept-time fault between a long command and a younger writer (DR7)
     - not built
   * - latency seeds
     - Fault tests on several latency seeds give identical records and image (DR8)
     - not built
   * - held read latency
     - No-hazard read behind a held one and behind other IDs (DR9)
     - not built
   * - halt clear reuse
     - The R2 sequence: cancelled producer, full ring, clear, new reader
     - not built
   * - host write between
     - The R3 sequence: host write between a producer and a linked reader
     - not built
   * - same-ID reads behind hold
     - The R5 sequence with more same-ID reads than the skid buffer holds
     - not built
   * - cancelled read error
     - A read error on a command already cancelled by an older fault raises no second fault
     - not built
   * - same-sector writes
     - Three commands writing one sector, with sources ready in reverse order
     - not built

Floating point
--------------

FP opcodes on both types against C99 arithmetic in the model, with
subnormal, overflow and NaN vectors in ``dv/tests/cases``, partial last
sectors and scalar B, and the integer-and-move build returning
UNSUPPORTED. Status: not built.

Targets
-------

The four targets of ``interface.rst`` are measured by top-level tests that
read the counters. Status: not built.

Cover points
------------

These cover points are planned for the coverage run. Each is to be counted
by the testbench monitors, and a point that no test hits fails that run.

* every opcode and type, with vector and scalar B where allowed
* every status code in a record
* a partial last sector on every operand kind
* a refused descriptor, a full ring, HALTED set and cleared
* host responses of two IDs returned out of acceptance order
* a vault port with its engine read tags all in use
* a bank allocation granted from the reserve
