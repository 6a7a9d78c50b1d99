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
``mpim_host_port``      583,902   -19.5    vault AR ready into the return ring
                                           head (input to register)
``mpim_vault_port``     16,515    +319.4   vault R ID to the host port's piece
(one of 32)                                (input to output)
``mpim_regs``           38,304    +506.1   ``seq_regs_unchecked`` to PSLVERR
                                           (input to output)
``mpim_sequencer``      164,651   +143.7   a vault port's record ready into the
                                           record loader
``mpim_writeback``      1,129,987 +153.5   command table into a walker's
                                           open-write count
``mpim_fetch_walker``   25,452    +248.5   entry run flag to the walker's tag
(one of 32)                                claim (input to output)
``mpim_fetch``          871,663   +52.7    a walker's key into the oldest-command
                                           tree
``mpim_opbuf_bank``     64,609    +131.4   a B reader's beat mapping (lane read
(one of 32)                                key) to a writeback read ready
                                           (input to output)
``mpim_lanes_fma``      44,220    +334.8   operand B into the first stage of the
(one of 32)                                low-half datapath
``mpim_lanes``          2,008,539 +104.6   a slice's opcode into the ALU sum
``mpim_opbuf``          2,726,348 -430.2   a lane result-write request through a
                                           bank to a lane read ready (input to
                                           output)
======================= ========= ======== ========================================

The host port row comes from the RTL of this release. Its total negative
slack is -19.5 ps, on the one path from a vault port's AR ready through
the reservation count into the return ring head. Register to register
paths have +18.7 ps, and no path from an input to an output fails. The
``mpim_regs`` row is from this release's RTL, and the ``mpim_sequencer`` row from the RTL
before the OR of ``host_seq_desc_open`` into ``seq_regs_unchecked``.

The other rows come from earlier RTL and have not been run again:
``mpim_writeback`` before the reads ahead of the release,
``mpim_fetch`` before the lane-link change and the split of the walker,
``mpim_lanes`` and ``mpim_opbuf`` before the conflict-free lane access.
The buffer no longer grants lane accesses and has no lane ready, so the
path of the ``mpim_opbuf`` row is gone from the RTL, but the whole buffer
has not been timed since. The integer-and-move units, run with
``FpEnable = 0`` on earlier RTL, give ``mpim_regs`` 38,603 cells at
+548.8 ps, ``mpim_lanes`` 568,534 cells at +115.3 ps and
``mpim_sequencer`` 158,826 cells at +85.2 ps.

The block runs of both builds have not been completed. The whole-buffer
run reads 2.4 million cells and takes about 50 minutes of synthesis, the
lanes run about the same, and the host port 56 minutes.
