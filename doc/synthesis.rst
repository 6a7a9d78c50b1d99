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
``mpim_vault_port``     15,058    +334.7   vault R data to the host port's piece
(one of 32)                                (input to output)
``mpim_host_port``      364,797   +65.5    host AW to host W ready (input to
                                           output)
``mpim_regs``           38,216    +548.3   APB address into the region table
``mpim_sequencer``      160,195   +127.3   a vault port's record ready into the
                                           release pointer
``mpim_writeback``      1,129,987 +153.5   command table into a walker's
                                           open-write count (earlier run of the
                                           same RTL)
``mpim_fetch_walker``   24,715    +208.9   entry run flag to the walker's tag
(one of 32)                                claim (input to output)
``mpim_fetch``          871,663   +52.7    a walker's key into the oldest-command
                                           tree
``mpim_opbuf_bank``     55,567    +96.7    lane result-write request to a
(one of 32)                                writeback read grant (input to output)
``mpim_lanes_fma``      44,220    +334.8   operand B into the first stage of the
(one of 32)                                low-half datapath
``mpim_lanes``          2,007,208          netlist only, see below
``mpim_opbuf``          2,468,328 -491.4   a lane read request through a bank to
                                           a writeback read ready (input to
                                           output), before the link-cap change
                                           of the slot table
======================= ========= ======== ========================================

The ``mpim_opbuf`` row was run with the bank as it was before the link cap
became a single compare of the free count (55,798 cells, +40.3 ps), so its
bank figures differ slightly from the bank row. In ``mpim_fetch`` the
registered entry class and work masks leave the command-table inputs with
no logic before the walkers, and the worst input path is the live ``run``
bit fanned out to the 32 walkers (+76.5 ps). In the whole buffer the input-to-output
paths fail. The writeback read ready waits for the lane requests of the
bank, and every lane request is decoded in all 32 banks and its ready is
collected from all of them. The lane request fields also reach the 32 banks
unbuffered in this netlist (-74.8 ps with no logic), which a placed design
would buffer. The register-to-register paths have +542.6 ps.

The following runs have not been completed on this RTL: the timing of ``mpim_lanes``, the three units of the integer-and-move build
and both blocks. They were started on a machine shared with other jobs, where
memory was exhausted and the load was about five times the core count, and
were stopped unfinished. The timing of ``mpim_lanes`` reads 2.0 million
cells, and OpenSTA takes about 4 kB per cell in these runs, so it needs about
8 GB on its own.
