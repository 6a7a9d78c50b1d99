Synthesis and timing
====================

Every unit is synthesized on its own with Yosys (``read_slang``) into the
ASAP7 RVT cells and timed with OpenSTA at the slow corner (SS) at 1,739 ps.
The RAM macros are ``fakeram7_64x256``. The constraints are in
``syn/mpim.sdc``. At a unit's ports, 30% of the period is taken by the
driving unit and 30% by the receiving one, so an input-to-register or
register-to-output path has 70% of the period and a path from an input
straight to an output has 40%. The reset is left untimed before placement.

A unit that is built from parts (``mpim_fetch_walker`` in ``mpim_fetch``,
``mpim_lanes_fma`` in ``mpim_lanes``, ``mpim_opbuf_bank`` in
``mpim_opbuf``) takes each part as a black box and times it through the
part's timing model. A timing model is written by OpenSTA
(``write_timing_model``) for every run. It carries the setup and hold
constraints of every input, the clock-to-output delay of every output and
every input-to-output delay, each as a table over slew and load, so a path
that crosses from one unit into another is timed through both sides. The
two builds (``mpim_full`` and ``mpim_intmove``) are synthesized in the same
way, with every unit as a black box and timed through its model. Paths
inside a unit are timed in that unit's own run.

The integer-and-move build runs ``mpim_sequencer``, ``mpim_regs`` and
``mpim_lanes`` again with ``FpEnable = 0`` and takes every other unit from
the runs of the full build. Its results are under ``build/synth/intmove``.

Each run leaves, under ``build/synth/<unit>``, the netlist, the timing
model, a summary of the worst paths per group (``timing.txt``), the full
reports of the worst setup and hold paths, the design-rule violators, and
the time and peak memory of the synthesis and of the timing run.

=========================== ==================================================
Make target                 Runs
=========================== ==================================================
``make synth-<unit>``       one unit, and the parts it is built from
``make synth-mpim_full``    every unit of the full build, then the block
``make synth-mpim_intmove`` the units of the integer-and-move build, then the
                            block
``make synth``              both builds
=========================== ==================================================

Results
-------

Slack is the worst setup slack in ps, and the cell count of a unit built
from parts includes the parts. A unit marked "one of 32" is instantiated
once per port.

======================= ========= ======== ========================================
Unit                    Cells     Slack    Worst path
======================= ========= ======== ========================================
``mpim_vault_port``     16,515    +319.4   vault R ID to the host port's piece
(one of 32)                                (input to output)
``mpim_host_port``      585,746   -302.6   the return buffer's target burst
                                           through the granule owner compare
                                           to the next target granule
``mpim_regs``           38,216    +548.3   APB address into the region table
``mpim_sequencer``      160,195   +127.3   a vault port's record ready into the
                                           release pointer, before the writeback
                                           busy mask of the flush
``mpim_writeback``      1,129,987 +153.5   command table into a walker's
                                           open-write count, before the reads
                                           ahead of the release
``mpim_fetch_walker``   25,452    +248.5   entry run flag to the walker's tag
(one of 32)                                claim (input to output), with its read
                                           side in ``mpim_fetch_reads``
``mpim_fetch``          871,663   +52.7    a walker's key into the oldest-command
                                           tree, before the lane-link change and
                                           the split of the walker
``mpim_opbuf_bank``     64,609    +131.4   a B reader's beat mapping (lane read
(one of 32)                                key) to a writeback read ready
                                           (input to output)
``mpim_lanes_fma``      44,220    +334.8   operand B into the first stage of the
(one of 32)                                low-half datapath
``mpim_lanes``          2,008,539 +104.6   a slice's opcode into the ALU sum,
                                           before the conflict-free lane access
``mpim_opbuf``          2,726,348 -430.2   a lane result-write request through a
                                           bank to a lane read ready (input to
                                           output), before the conflict-free
                                           lane access
======================= ========= ======== ========================================

Rows marked "before" were run on the RTL before the named change of the
last round of work and have not been rerun on the landed RTL. The
integer-and-move units, run with ``FpEnable = 0``, give ``mpim_regs``
38,603 cells at +548.8 ps, ``mpim_lanes`` 568,534 cells at +115.3 ps and
``mpim_sequencer`` 158,826 cells at +85.2 ps (before the writeback busy
mask).

The lanes' done pointer took the sequencer's head in the cycle it moved
(-66.8 ps into the done pointer), and the head is now taken one cycle
late.

The buffer no longer grants lane accesses. The lanes place them without
clashes, the buffer registers them on their way to the banks, and no lane
ready exists, so the -430.2 ps path of the earlier run is gone from the
RTL. The whole-buffer and lanes runs have not been repeated on this RTL,
so the two rows above are from the earlier RTL. A bank run of the same
change before the fill claim failed by 340.1 ps from the flush input
through the fill's flush kill to the writeback read ready. The writeback
now gives way to the fill head's claim, which leaves out the kill. Earlier
bank runs missed by 0.3 ps on the link request into the slot map's valid
bits and by 142.0 ps on the link request into the free count, both input
to register. The link check now reads a copy of the request registered
with the map read, and the bank meets timing with 131.4 ps to spare, its
worst path running from a B reader's beat mapping to a writeback read
ready. In the earlier trial of registered lane readies the writeback
read ready of the whole buffer was left at -185.9 ps, and that path is not
changed here, so it is expected to remain.

The block runs of both builds have not been completed. The whole-buffer
run reads 2.4 million cells and takes about 50 minutes of synthesis, and
the lanes run about the same, so the block runs were left for a machine
with no other jobs.
