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

The minimum input delay of the SDC (2% of the period) credits no clock
latency at the driving flop, while the capturing flop sits behind the
unit's own clock tree. Every registered input therefore misses hold at BC
by about the insertion delay of the tree (about 95 ps in
``mpim_vault_port``) until buffers are added in front of it. The flow
stops hold repair once the buffers it adds reach a fifth of the design,
which is too few for a unit with a wide registered interface, so
``syn/pnr_cts.tcl`` repeats the repair after clock-tree synthesis with no
such cap. The hold buffers are counted in the cell figures below.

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

No unit has completed the flow yet. The first run (``make pnr
UNIT=mpim_vault_port``, default parameters) was made on the vault port
before its reset-flop change and was stopped in detailed routing, in the
second router iteration with 3,339 violations left at its midpoint. The slack below was read after global routing, with
parasitics estimated from the global routes rather than extracted, so it
is not a sign-off figure. Slack is in ps.

============================ ==================
Figure                       ``mpim_vault_port``
============================ ==================
Cells after flow synthesis   15,100
Cells after global routing   23,484
Hold buffers                 6,884
Cell area                    2,769.5 um2
WC setup slack               +136.9
WC hold slack                +42.9
BC setup slack               +418.4
BC hold slack                +15.4
Router violations            4,244 after the first iteration
Time to global routing       43 min
Peak memory                  4.8 GB (detailed routing)
============================ ==================

The worst WC setup path runs from ``rst_ni`` to ``vp_host_ar_ready_o``
(input to output), because the reset gates the port's ready. The hold
buffers are about 29% of the cells. Without the repair of
``syn/pnr_cts.tcl`` the flow stopped at 3,472 buffers with -92.2 ps of
hold slack left. The times were measured on a machine shared with other
jobs (load average about 30 on eight cores), where the detailed router took
about 40 minutes per iteration.

No other unit and no reduced-size run has been laid out.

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
