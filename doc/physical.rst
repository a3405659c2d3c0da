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
syn/synth.mk gives the two targets. The flow needs FLOW_HOME to point at
OpenROAD-flow-scripts.

.. code-block:: sh

   make synth                          # whole block, build 1_1_1
   make synth SYN_BUILD=0_0_1          # another build, as EC_TR_BIQUAD
   make synth SYN_TOP=pk_adapt         # one unit as the top
   make pnr                            # the full flow to a routed block

make synth runs the flow's synthesis and placement steps and reads timing
after placement. The synthesized netlist carries the synchronized reset as one
unbuffered net to every flop, so its recovery paths say nothing before
placement buffers that net. The floorplan step would otherwise spend hours
resizing gates against it, so make synth runs that step with a setup margin
that switches its timing repair off. make pnr runs the flow with its own
defaults.

syn/report.py reads the flow's statistics and metrics files. It prints cells
and flops after synthesis and the worst setup and hold slack of the two
corners, and fails when a file or a figure is missing or not numeric, when a
slack is negative, or (for pnr) when the router reports a DRC violation.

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

The whole block in build 1_1_1 went through the synthesis step of ``make
synth``:

.. list-table::
   :header-rows: 1

   * - target
     - build
     - cells after synthesis
     - flops
   * - make synth
     - 1_1_1
     - 251,297
     - 25,190

This is about twice the 80,000 to 120,000 cells and 12,000 flops of the plan.
The largest units are the adaptation engine, the echo canceller with its
192-word store, the DFE with its tail sections and the bank manager with its
four banks.

The placement step of that run had not finished when these notes were
written, so the block has no timing figure yet, and neither ``make pnr`` nor a
unit-by-unit layout has been run. Past 40,000 cells layout has to run unit by
unit (``SYN_TOP``), from the same configuration and constraints.
