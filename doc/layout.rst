Layout and gate-level check
===========================

Units are placed and routed one at a time with the stock OpenROAD flow on
ASAP7. ``make pnr UNIT=<module>`` runs the flow from ``syn/config.mk`` on
the unit named, and ``PARAMS="Name=value ..."`` overrides its top
parameters. The constraint file is the one that synthesis uses,
``syn/mpim.sdc``, so every port has its own minimum and maximum delay. The
flow synthesizes the unit again with ``read_slang``, maps it with its own
ABC script, places it, builds the clock tree and routes it, with two
threads. The RAM wrapper maps to the ``fakeram7_64x256`` macro.

The block is about eight million cells, so it is laid out unit by unit. A
unit above about 60,000 cells is laid out at a reduced size set by its
parameters (for example four vault ports and four commands, or one lane
slice). Every RTL file of the full build must be laid out in at least one
run.

Timing is checked at 1,739 ps at two corners:

====== ======================= ========= ============
Corner Cells                   Supply    Temperature
====== ======================= ========= ============
WC     RVT, slow (SS)          0.63 V    100 C
BC     RVT, fast (FF)          0.77 V    25 C
====== ======================= ========= ============

The RAM macro has one Liberty model, which is used at both corners. Unlike
the synthesis runs, the layout times the reset: the clock is propagated,
and ``rst_ni`` is an input with the SDC delays, checked for recovery and
removal at every flop.

Hold repair
-----------

A partner flop sits on a clock tree balanced to the same insertion delay
as the unit's own, so its clock arrives about one insertion delay after
the ideal edge (86 to 107 ps at BC in ``mpim_vault_port``'s tree). The SDC
allows 25 ps of skew between the two trees: the minimum input delay
credits an early partner latency of 60 ps plus a clock-to-q, and the
minimum output delay holds the partner's hold time behind a late latency
of 132 ps. These values are set for BC, where hold is tightest. A hold
uncertainty of 15 ps covers jitter and local skew. The maximum delays keep
the 30% budgets of synthesis. ``make pnr-check`` writes the clock
insertion delay of each corner to ``mpim_clock_latency.txt`` beside the
slack report, so the credited latency can be compared with the unit's own
tree.

The flow stops hold repair once the buffers it adds reach a fifth of the
design, so ``syn/pnr_cts.tcl`` repeats the repair after clock-tree
synthesis with no such cap. The repair works to a hold margin of 30 ps,
because the routed parasitics reduce hold slack after the repair (by up to
23 ps on the vault port's outputs with a margin of 10 ps). The hold
buffers are counted in the cell figures below.

A unit whose pins need more die edge than its cells give at the default
45% utilization is placed at a lower one in ``syn/config.mk``
(``mpim_regs`` at 25%, because its region table puts 5,545 pins on the
edge).

Check
-----

``make pnr`` ends with ``make pnr-check``, which can also be run on its
own. It opens the routed design with the parasitics extracted by the flow
(``syn/pnr_report.tcl``) and writes the worst setup and hold slack per
corner, the number of signal nets without a routed wire, and the cells and
area without filler, decap and tap cells. ``syn/pnr_check.sh`` then reads
that report and the router's violation count, and fails unless every net
is routed, the router reports no DRC violation and no slack is negative. A
missing report, a missing figure or a line it cannot parse also fails.

The flow leaves its results, reports and logs under
``build/pnr/<unit>``.

Results
-------

Slack is in ps, from ``make pnr-check`` on the routed design with the
parasitics extracted by the flow. Cells and area leave out filler, decap
and tap cells.

=================== ========== ======= ====== ===== ======== ======== ======== ======== ===================
Unit                Parameters Cells   Area   DRC   WC setup WC hold  BC setup BC hold  Flow time, memory
                                       (um2)
=================== ========== ======= ====== ===== ======== ======== ======== ======== ===================
``mpim_vault_port`` default    25,591  3,014  0     +67.6    +68.9    +409.1   +3.2     29 min, 6.7 GB
=================== ========== ======= ====== ===== ======== ======== ======== ======== ===================

The vault port run passes every check of ``syn/pnr_check.sh``, with every
net routed, on the RTL that lands and the present SDC. Its clock tree has
an insertion delay of 88 to 106 ps at BC, and the repair after clock-tree
synthesis inserted 6,794 hold buffers. A run with the earlier partner
latencies (70 ps early, 120 ps late) and no hold margin ended with a BC
hold slack of -1.9 ps, and one with the present latencies and a margin of
10 ps with -12.8 ps, both on the vault port's outputs.

The first run of ``mpim_regs`` stopped at pin placement (5,545 pins
against 4,452 places at 45% utilization). It has not been run again at
25%. A run of ``mpim_lanes_fma`` (default parameters) reached detailed
routing and was stopped there, so it has no figures. No other unit has
been laid out, so most RTL files of the full build have not yet been
through a layout.

Gate-level check
----------------

The integer-and-move block at four ports and four commands is synthesized
as one flat netlist (``make synth-gate``, with the synthesis scripts of
``make synth``) and checked in two ways by ``make pnr-gate``
(``syn/gate_check.sh``):

- Reset from X. Icarus runs the netlist with the ASAP7 cell models, in
  which every flop starts at X. The inputs are held at zero, the reset is
  asserted for eight cycles and released, and every handshake output
  (each ``valid`` and ``ready``), ``pslverr`` and ``irq_o`` must be known
  in the last reset cycle and in each of the 32 cycles after it.
- One top-level test. Yosys flattens the cell functions of the Liberty
  files into plain logic, and the top-level testbench runs on that netlist
  in Verilator at the ``intmove4`` size. The test is ``copy`` seed 2 with
  ``+VAULT_STALL=40`` unless another is named
  (``make pnr-gate GATE_TEST="int_ops 1"``).

The gate-level check has not been run, because the synthesis of its
netlist (about the size of the four-port block) was not completed. The reset testbench and the script were tried on the
``mpim_vault_port`` netlist of the flow: every control output was known
after reset, and with the reset never asserted the same testbench failed
on 264 unknown outputs.
