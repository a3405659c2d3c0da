Pukekohe-DFE physical design notes
==================================

We synthesize and lay out the equalizer with the stock OpenROAD-flow-scripts
flow on the ASAP7 7.5-track RVT library. Yosys reads the RTL through the slang
front end, flattens the block and maps it at the slow corner. The flow times
it at the slow (WC) and the fast (BC) corner with an ideal clock until clock
tree synthesis.

Running
-------

syn/config.mk and syn/constraint.sdc are the whole flow configuration, and
syn/synth.mk gives the targets. The flow needs FLOW_HOME to point at
OpenROAD-flow-scripts.

.. code-block:: sh

   make synth                          # whole block, build 1_1_1
   make synth SYN_BUILD=0_0_1          # another build, as EC_TR_BIQUAD
   make synth SYN_TOP=pk_adapt         # one unit as the top
   make synth_sta SYN_TOP=pk_adapt     # synthesis and OpenSTA only
   make pnr                            # the full flow to a routed block

make synth runs the flow's synthesis and placement steps and reads timing
after placement. The synthesized netlist carries the synchronized reset as one
unbuffered net to every flop, so its recovery paths say nothing before
placement buffers that net. The floorplan step would otherwise spend hours
resizing gates against it, so make synth runs that step with a setup margin
that switches its timing repair off. make pnr runs the flow with its own
defaults.

make synth_sta stops after synthesis and times the netlist with OpenSTA
(syn/sta.tcl) at the slow corner, with an ideal clock and no wires. Only data
pins are timed, and paths that start at the reset synchronizer are left out,
because that net is not buffered yet. It is the quick read of a unit, and it
takes minutes where placement takes an hour for the whole block. Its figures
are optimistic by the wire delay, which took up to about 500 ps from the
worst path of the units we placed (see below).

syn/report.py reads the flow's statistics and metrics files. It prints cells
and flops after synthesis and the worst setup and hold slack of the two
corners, and fails when a file or a figure is missing or not numeric, when a
slack is negative, or (for pnr) when the router reports a DRC violation. For
make synth_sta it reads the OpenSTA log instead and prints the worst setup
slack of each path class (flop to flop, port to flop, flop to port and port to
port).

Constraints
-----------

syn/constraint.sdc holds the constraints, in ps and fF.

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
     - false path
     - asserted at once and released through the two-flop synchronizer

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

Whole block
~~~~~~~~~~~

The whole block in build 1_1_1 went through the synthesis step of ``make
synth`` from the RTL of commit d823b53. We timed its netlist with syn/sta.tcl,
the script of make synth_sta.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells after synthesis
     - 272,542
   * - flops
     - 26,895
   * - worst setup slack, WC, no wires
     - 360 ps, port to port (paddr to prdata, the APB read mux)
   * - worst flop-to-flop slack
     - 1001 ps (pole projection in the monitor, mon_a2_s2 to mon_qpart_lo_s3)
   * - worst port-to-flop slack
     - 976 ps (paddr to the echo store read register)
   * - worst flop-to-port slack
     - 1477 ps (rmax register to prdata)

No path fails before placement. An earlier build of the block synthesized to
251,297 cells and 25,190 flops, which is about twice the 80,000 to 120,000
cells and 12,000 flops of the plan. The largest units are the monitor with
its four banks, the adaptation engine and the echo canceller.

The same run of ``make synth`` then placed the block. After detailed
placement, at the worst of the WC and BC corners:

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - instances after placement
     - 284,669
   * - worst setup slack
     - 0.86 ps, paddr to prdata (the zero-wait-state APB read)
   * - worst flop-to-flop setup slack
     - 415 ps (regs_ctrl_q to the Farrow final product register)
   * - worst hold slack
     - 31.1 ps (mon_lane_hist in the monitor)
   * - total negative slack
     - 0

The APB read runs from paddr through the read multiplexer to prdata in one
cycle and has only the 1,200 ps that the 900 ps input and output delays
leave, so it is the path to watch after routing.

Units before placement
~~~~~~~~~~~~~~~~~~~~~~

Every large unit went through ``make synth_sta SYN_TOP=<unit>`` in build
1_1_1, from the RTL of commit b2b8dac. Slack is the worst setup slack at WC
without wires. A unit port is budgeted as in the constraints above, so a
port-to-flop path has 70 % of the cycle and a feedthrough 40 %.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - worst slack
     - worst path
     - flop to flop
   * - pk_mon
     - 82,203
     - 9,263
     - 593 ps
     - dp_restart to mon_a_reload (feedthrough)
     - 1364 ps
   * - pk_adapt
     - 43,126
     - 3,298
     - 871 ps
     - dp_restart to adapt_wr_en (feedthrough)
     - 1200 ps
   * - pk_ec
     - 39,575
     - 4,083
     - 1070 ps
     - in_sample to ec_resid
     - 1700 ps
   * - pk_ffe
     - 32,541
     - 1,874
     - 1006 ps
     - dp_restart to ffe_sat_evt (feedthrough)
     - 1803 ps
   * - pk_dfe
     - 29,196
     - 1,986
     - 652 ps
     - dp_restart to the biquad product register
     - 1416 ps
   * - pk_tr
     - 21,552
     - 1,810
     - 464 ps
     - dp_restart to the Farrow final product
     - 1251 ps
   * - pk_regs
     - 16,958
     - 2,298
     - 593 ps
     - pwdata to regs_rmax (feedthrough)
     - 2398 ps
   * - pk_lc
     - 4,419
     - 299
     - 949 ps
     - ec_resid to the AGC product
     - 1752 ps
   * - pk_seq
     - 4,327
     - 255
     - 98 ps
     - regs_restart to seq_restart_pulse_next (feedthrough)
     - 1569 ps
   * - pk_seq_strobe
     - 195
     - 48
     - 1025 ps
     - dp_restart to seq_tx_wdog_next (feedthrough)
     - 2637 ps

The thinnest unit path is the restart feedthrough of pk_seq. It runs from
regs_restart through the state select and the budget comparison to
seq_restart_pulse_next, and it meets the 40 % feedthrough budget with about
100 ps to spare. In the block regs_restart is a flop of pk_regs, and the path
does not show among the worst hundred.

The units that changed since were run again from the RTL of commit 8b3c97e
(the biquad input shift, the S24F23 echo store and the sequencer changes),
with the same flow and syn/sta.tcl.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - worst slack
     - worst path
     - flop to flop
   * - pk_ec
     - 54,642
     - 5,691
     - 1160 ps
     - tx_valid to the echo store read register
     - 1747 ps
   * - pk_adapt
     - 44,959
     - 3,441
     - 803 ps
     - dp_restart to adapt_wr_en (feedthrough)
     - 1149 ps
   * - pk_dfe
     - 30,024
     - 2,098
     - 579 ps
     - dp_restart to the biquad product register
     - 1354 ps
   * - pk_seq
     - 4,519
     - 267
     - 196 ps
     - regs_restart to seq_restart_pulse_next (feedthrough)
     - 1625 ps

The new logic of the biquad input shift is not near the limit. The worst path
into the tail output register (shifted product sum) has 1407 ps and the worst
into the gradient factor store (shift, rounding and overflow check) 1432 ps.

Placed units
~~~~~~~~~~~~

Four units went through ``make synth SYN_TOP=<unit>`` (synthesis and
placement) in build 1_1_1, from the RTL of commit b2b8dac. Slack is the worst
of the WC and BC corners after detailed placement, with wires estimated from
the placement.

.. list-table::
   :header-rows: 1

   * - unit
     - setup slack
     - hold slack
     - setup slack before placement
     - worst path after placement
   * - pk_tr
     - 211 ps
     - 33 ps
     - 464 ps
     - lc_valid to the Farrow final product
   * - pk_dfe
     - 270 ps
     - 38 ps
     - 652 ps
     - dp_restart to the first-order tail product register
   * - pk_seq
     - 92 ps
     - 28 ps
     - 98 ps
     - regs_restart to seq_restart_pulse_next
   * - pk_mon
     - 102 ps
     - 27 ps
     - 593 ps
     - dp_restart to mon_capture_bank (feedthrough)

The worst path of pk_mon is the capture select. dp_restart enters a select
that drives all 1,320 bits of the capture bank, and placement buffers it in a
chain of six buffers (about 780 ps). In the block dp_restart comes from flops
instead of a port with 900 ps of input delay, so the path has more room there.
Flop to flop, pk_mon has 1026 ps after placement.

Not measured
~~~~~~~~~~~~

* Placement of pk_adapt, pk_ec, pk_ffe, pk_regs and pk_lc, so their slack
  after wires is not known. Every one of them has at least 590 ps before wires.
  Placement took 250 to 490 ps from the worst path of pk_tr, pk_dfe and pk_mon.
* Builds other than 1_1_1, and the bypass registers and the reset
  synchronizer on their own.
* Clock tree, routing and ``make pnr``, so there is no routed slack, no hold
  figure with a real clock tree and no DRC count.
* Recovery and removal of the reset, which need the buffered reset tree.
