Pukekohe-DFE physical design notes
==================================

We synthesize and lay out the equalizer with the stock OpenROAD-flow-scripts
flow on the ASAP7 7.5-track RVT library. Yosys reads the RTL through the slang
front end, flattens the design and maps it at the slow corner. The flow times
it at the slow (WC) and the fast (BC) corner.

The whole block is about 272,000 cells, far more than the flow can route in
one run on a 24 GB machine, so the routed layout is made piece by piece from
one configuration and one SDC. A piece is a unit, or the submodule of a unit
past 40,000 cells. The whole block is synthesized and timed before placement.

Running
-------

syn/config.mk and syn/constraint.sdc are the whole flow configuration, and
syn/synth.mk gives the targets. The flow needs FLOW_HOME to point at
OpenROAD-flow-scripts. SYN_TOP selects the piece and SYN_BUILD the build
(EC_TR_BIQUAD, 1_1_1 by default).

.. code-block:: sh

   make pnr SYN_TOP=pk_dfe SYN_CORES=3     # one piece to a routed layout
   make pnr_units SYN_CORES=3              # every piece in turn
   make pnr_units PNR_PIECES="pk_lc pk_seq"
   make pnr_report SYN_TOP=pk_dfe          # verdict of a finished run again
   make synth_sta SYN_TOP=pk_dfe_top       # whole block, synthesis and OpenSTA
   make synth SYN_TOP=pk_dfe_top           # whole block, synthesis and placement
   make gate_x                             # netlist from X in Icarus
   make gate_test                          # one top-level test on the netlist

make pnr runs the flow with its own defaults from synthesis to the final
database. syn/corners.tcl then reads the final database with the extracted
parasitics. At each corner it reports the worst path of each path group on its
own line, sorted by slack:

* setup and hold of the clock group, which holds every register, input and
  output path
* recovery and removal of the asynchronous group
* setup and hold of any other group that holds a path

It also reports the worst path over all groups, and every signal net with more
than one pin and no wire. syn/report.py fails the run on any of the following:

* a missing report, log or figure, or a line it cannot parse
* a clock group without a timed setup or hold path at WC or BC
* negative slack in any group line at WC or BC
* a worst path over all groups that is worse than every group line
* a router DRC violation
* an unrouted net
* a port other than clk without both a minimum and a maximum delay in the
  final SDC, or rst_n without its false path

An empty asynchronous group is printed as having no timed path. A piece has
no timed recovery or removal check, because rst_n has its false path there and
the reset synchronizer belongs to pk_dfe_top. The report gives
cells and flops after synthesis, the cell area, each group line with its path,
the DRC count, the flow time (the sum of the step times the flow logs) and the
commit of the tree, and writes the same figures as one line to pnr.row in the
run folder.

make pnr_units lays out the pieces one after another and lists the failures
at the end. The default list is:

.. list-table::
   :header-rows: 1

   * - unit
     - pieces
   * - pk_dfe, pk_ffe, pk_lc, pk_seq, pk_seq_strobe, pk_tr, pk_regs
     - the unit itself
   * - pk_mon
     - pk_mon_bank, pk_mon_prop, pk_mon_recip, pk_mon_project, pk_mon_region
   * - pk_ec
     - pk_ec_store
   * - pk_adapt
     - pk_adapt_sens, pk_adapt_lane

The logic that pk_mon, pk_ec and pk_adapt keep outside their submodules is not
covered by any piece. It is part of the whole-block synthesis only. The reset
synchronizer and the glue of pk_dfe_top are small and are likewise left to the
whole block.

A detailed route of about 30,000 cells grows past 8 GB and had not finished
after an hour on three threads of a loaded machine. At most two layouts should
run at once on a 24 GB machine, and a large one only while no top-level
testbench is being built. The flow resumes a killed run from the last step it
finished, so make pnr can simply be started again.

make synth_sta stops after synthesis and times the netlist with OpenSTA
(syn/sta.tcl) at both corners with an ideal clock and no wires. It prints the
same group lines as syn/corners.tcl, and the worst setup path at WC from flop
to flop, port to flop, flop to port and port to port. Only data pins are
timed, and paths that start at the reset synchronizer are left out, because
that net is not buffered yet, so the asynchronous group is empty. Hold before
the flow's repair is given for information only, so the verdict is on setup.
It is the quick read of the whole block, because placement of 272,000 cells
takes hours and more memory than a shared machine has.

make synth runs synthesis and placement and reads timing after placement. The
synthesized netlist carries the synchronized reset as one unbuffered net to
every flop, and the floorplan step would spend hours resizing gates against
it, so make synth runs that step with a setup margin that switches its timing
repair off.

Gate level
~~~~~~~~~~

Both gate-level targets synthesize the whole block in build 1_1_1 (GATE_BUILD)
when the netlist is missing or older than the RTL, and never keep it.

* make gate_x runs dv/gate/pk_gate_x_tb.v in Icarus on the netlist with the
  platform's RVT cell models. Every flop starts unknown. The strobes, the bus
  selects and test_mode are low and every other input is X. The bench holds
  rst_n low for eight cycles, releases it and runs 400 idle cycles, then reads
  BUILD. It fails if lock, alarm, dec_strobe, pready or pslverr is unknown at
  any edge from the third reset cycle on, or if the read does not complete
  with known data, pslverr low and the version and build fields of 1_1_1.
* make gate_test runs one top-level test (GATE_TEST, apb_regs by default) in
  Verilator on the netlist. Verilator does not take the cell models, so
  syn/gate_flat.tcl has Yosys rebuild the netlist from the Liberty functions
  and flatten it. dv/gate/pk_dfe_top_gate_wrap.v gives it the name and
  parameters of the RTL top and stops a run whose build differs from the
  netlist. The checkers bind to RTL modules and are left out.

Constraints
-----------

syn/constraint.sdc holds the constraints, in ps and fF. Every piece and the
whole block are timed with the same file, so a port of a piece is budgeted as
if a flop of the neighbouring logic sat on the other side.

.. list-table::
   :header-rows: 1

   * - item
     - value
     - reason
   * - clock clk
     - 3000 ps (333.33 MHz)
     - block clock
   * - input delay, max
     - 900 ps
     - 30 % of the cycle for the launching flop and route outside
   * - input delay, min
     - 20 ps
     - clock-to-q of a neighbouring flop at the fast corner, no wire
   * - output delay, max
     - 900 ps
     - 30 % of the cycle for route and setup outside
   * - output delay, min
     - -20 ps
     - minus the hold time of the receiving flop at the fast corner
   * - input drive
     - BUFx2_ASAP7_75t_R
     - typical driver of a neighbouring block
   * - output load
     - 4 fF
     - a short wire and a few gate inputs
   * - rst_n
     - false path, where the port exists
     - asserted at once and released through the two-flop synchronizer

A port-to-flop path therefore has 70 % of the cycle and a feedthrough 40 %.
rst_n carries the same input delays as the other inputs, so the check of
syn/report.py finds them, but no path from it is timed. In a piece the port
stands for the synchronized reset, whose recovery check belongs to the whole
block after the reset tree is built. pk_mon_region and pk_mon_project have no
reset.

.. list-table::
   :header-rows: 1

   * - corner
     - library
     - use
   * - WC
     - SS, 0.63 V, 100 C
     - mapping, setup
   * - BC
     - FF, 0.77 V, 25 C
     - hold, and setup as a cross-check

Results
-------

Routed pieces
~~~~~~~~~~~~~

The pieces below were laid out by ``make pnr_units`` in build 1_1_1 on four
threads from the RTL of main at 5b74229 and judged by ``make pnr_report``.
Area is the cell area in um2, and the flow time is the sum of the step times.
Every routed piece has both delays on every port.

.. list-table::
   :header-rows: 1

   * - piece
     - cells
     - flops
     - area
     - DRC
     - unrouted nets
     - flow time
     - verdict
   * - pk_seq_strobe
     - 195
     - 48
     - 41
     - 0
     - 0
     - 4 min
     - pass
   * - pk_mon_recip
     - 564
     - 75
     - 86
     - 0
     - 0
     - 5 min
     - pass
   * - pk_lc
     - 4,419
     - 299
     - 574
     - 0
     - 0
     - 15 min
     - pass

Slack is in ps from the final database with extracted parasitics and
propagated clocks. Setup and hold are those of the clock group, and no other
group holds a path. rst_n has its false path in every piece, so the
asynchronous group is empty and recovery and removal are not timed.

.. list-table::
   :header-rows: 1

   * - piece
     - corner
     - setup
     - hold
     - recovery
     - removal
   * - pk_seq_strobe
     - WC
     - 924.1
     - 19.4
     - not timed
     - not timed
   * - pk_seq_strobe
     - BC
     - 1075.0
     - 21.5
     - not timed
     - not timed
   * - pk_mon_recip
     - WC
     - 1737.4
     - 14.9
     - not timed
     - not timed
   * - pk_mon_recip
     - BC
     - 1941.5
     - 11.4
     - not timed
     - not timed
   * - pk_lc
     - WC
     - 883.0
     - 15.5
     - not timed
     - not timed
   * - pk_lc
     - BC
     - 1551.3
     - 11.2
     - not timed
     - not timed

The worst setup and hold paths of these pieces all start at an input port.
In pk_lc, setup is limited by ec_resid to the product register lc_prod_s1 and
hold by seq_agc_enable to the AGC accumulator.

Pieces not routed
~~~~~~~~~~~~~~~~~

pk_mon_region (4,016 cells, 399 flops, RTL of main at 5b74229) stops in clock
tree synthesis in ``make pnr_units`` with RSZ-0060. Once the clock tree is
built, 187 endpoints fail hold, with the worst at -137.6 ps (in_rmax[18] to
mon_rmax_s1[18]). Every one of them is a first-stage register fed from an
input port (mon_rmax_s1, mon_rsq_s1, mon_a1_mag_s1, mon_a2_mag_s1,
mon_p1_mag_s1, mon_p2_mag_s1, mon_bound_s1). The 20 ps minimum input delay
sees none of the clock insertion delay that these flops get. The hold repair
stops at its limit of 889 buffers with -15.1 ps left (in_p1[1] to
mon_p1_mag_s1[1]). Setup is positive throughout.

pk_dfe (30,955 cells, 2,098 flops) was laid out by ``make pnr SYN_TOP=pk_dfe``
from bf9503f, whose RTL differs from 5b74229 only in pk_dfe, which keeps its
decision ports through a restart. After global route the flow reports a
setup slack of 238.8 ps and a hold slack of 26.0 ps, the worst of both
corners. The detailed route did not finish. It was stopped three times while
top-level testbenches were being built beside it, the last time at 8.5 GB
after 90 % of its first pass, with 3,633 violations left for the later
passes. That run also predates the change that carries the FFE saturation
flag of a symbol to its decision, so the current pk_dfe has not been laid
out.

The other pieces (pk_ffe, pk_seq, pk_tr, pk_regs, pk_mon_bank, pk_mon_prop,
pk_mon_project, pk_ec_store, pk_adapt_sens and pk_adapt_lane) were not laid
out from this RTL.

Whole block
~~~~~~~~~~~

The whole block in build 1_1_1 was synthesized by ``make synth_sta
SYN_TOP=pk_dfe_top`` from the RTL of main at 51dfa12 and timed at both
corners. Slack is without wires and with an ideal clock, and hold is before
the flow's repair. Recovery and removal checks are off there and the
constraints set no other exception, so the figures are those of the clock
group.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells after synthesis
     - 272,200
   * - flops
     - 27,227
   * - cell area
     - 35,402 um2
   * - setup slack, WC
     - 361.0 ps, paddr[4] to prdata[14] (the APB read feedthrough)
   * - setup slack, BC
     - 789.4 ps, same path
   * - hold slack, WC
     - 30.3 ps, tx_strobe to the transmit strobe grid
   * - hold slack, BC
     - 23.7 ps, same path
   * - worst flop-to-flop setup slack, WC
     - 1004.9 ps (adaptation lane 0 to the write data of lane 1)
   * - worst port-to-flop setup slack, WC
     - 1051.3 ps (paddr to the echo store read register)
   * - worst flop-to-port setup slack, WC
     - 1444.2 ps (rmax register to prdata)

No path fails before placement. The APB read feedthrough is gone in main at
43fd122, where PRDATA and PSLVERR come from flops. The whole block was
not placed (``make synth``), because placement of 272,000 cells needs hours
and more memory than the machine had free beside the layouts and the
testbench builds. A synthesis of main at 43fd122 was started and stopped for
the same reason.

Gate level
~~~~~~~~~~

``make gate_x`` passed on the netlist of main at 51dfa12 in build 1_1_1. Every
control output was known from the third reset cycle to the end of the run, and
the BUILD read returned version 1 with the EC, TR and biquad bits set, with
pslverr low. dec_symbol, dec_soft and dec_error were 0 at the end of the run.
The bench has since gained the test_mode pin of main at 43fd122 and has not
been run on that netlist.

``make gate_test`` was not run to the end. Its Yosys step and its Verilator
build of the testbench with 272,000 cells need more memory than the machine
had free while the layouts ran, and they were stopped.
