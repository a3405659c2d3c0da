Pukekohe-DFE physical design notes
==================================

We synthesize the equalizer with OpenROAD-flow-scripts on the ASAP7 7.5-track
RVT library. Yosys reads the RTL through the slang front end, flattens the
block and maps it at the slow corner. OpenSTA then times the netlist at the
slow and the fast corner. The shipped build is synthesized (EC_ENABLE = 0,
TR_ENABLE = 0, BIQUAD_ENABLE = 1), and any single unit can be synthesized as
the top with the same constraints.

Running
-------

The targets live in syn/synth.mk, which the top Makefile includes.

.. code-block:: sh

   make synth                      # whole block, pk_dfe_top
   make synth SYN_TOP=pk_ffe       # one unit as the top
   make -k synth-units             # pk_ffe, pk_dfe, pk_lc, pk_mon, pk_seq, pk_regs
   make pnr                        # full flow to GDS, not yet run

Every run copies rtl/ into build/syn/<top>/src first and reads only that copy.
The RTL can be edited while the flow runs. The copy keeps the file times, and
for an unchanged snapshot only the timing step reruns. The flow needs FLOW_HOME to point at OpenROAD-flow-scripts.

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - SYN_TOP
     - pk_dfe_top
     - top module for synth and pnr
   * - SYN_UNITS
     - the six units above
     - tops for synth-units
   * - SYN_CORES
     - 2
     - threads given to OpenROAD
   * - SYN_PATHS
     - 20
     - register pairs listed and reported in full
   * - SYN_MARGIN
     - 150
     - setup slack in ps below which every register pair is listed

The results of a run are in build/syn/<top>:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - src/manifest.txt
     - commit, edited files and checksums of the snapshot
   * - synth.log, sta.log
     - flow output of synthesis and of the timing step
   * - syn_result.txt
     - the summary printed at the end of the run
   * - syn_summary.txt
     - one key and value per line, read by the pass check
   * - syn_timing.rpt
     - slack per corner, register-pair tables and full paths
   * - reports/asap7/<top>/base
     - Yosys statistics and check report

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

A combinational feedthrough such as the APB read (paddr to prdata) gets the
remaining 1200 ps.

The reset nets have no buffer tree before placement, and their delay means
nothing there. The timing step switches off recovery and removal checks
and cuts every path through a net that reaches an asynchronous set or clear
pin. Only data pins are timed after synthesis, and the reset tree is timed
after placement.

.. list-table::
   :header-rows: 1

   * - corner
     - library
     - use
   * - WC
     - SS, 0.63 V, 100 C
     - mapping and setup
   * - BC
     - FF, 0.77 V, 25 C
     - hold, and setup as a cross-check

Pass criteria
-------------

make synth fails when any of these holds:

* setup slack is negative at WC or BC,
* a line of the timing summary is missing, not numeric or not understood,
* the netlist has a latch or a combinational loop, or the Yosys check reports
  a problem,
* a flow step fails.

Hold slack is printed but does not fail the run, because hold is repaired
after clock-tree synthesis.

Results
-------

Each run below read its own snapshot of the RTL in the shipped build, and the
seven snapshots were taken within twelve minutes of each other. Run times are
wall-clock times on a shared, loaded machine. Slack is in ps.

.. list-table::
   :header-rows: 1

   * - target
     - top
     - cells
     - flops
     - synthesis
     - timing
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - make synth
     - pk_dfe_top
     - 92,574
     - 12,424
     - 445 s
     - 54 s
     - 451.6
     - 30.3
     - 855.3
     - 21.4
   * - make -k synth-units
     - pk_ffe
     - 24,180
     - 1,810
     - 129 s
     - 28 s
     - 1000.0
     - 41.7
     - 1105.0
     - 29.4
   * - make -k synth-units
     - pk_dfe
     - 15,067
     - 1,229
     - 70 s
     - 19 s
     - 1113.1
     - 51.6
     - 1158.8
     - 29.8
   * - make -k synth-units
     - pk_lc
     - 4,419
     - 299
     - 39 s
     - 11 s
     - 949.1
     - 27.2
     - 1548.2
     - 22.2
   * - make -k synth-units
     - pk_mon
     - 39,633
     - 6,572
     - 179 s
     - 50 s
     - 843.1
     - 8.2
     - 1506.8
     - 12.9
   * - make -k synth-units
     - pk_seq
     - 4,380
     - 255
     - 36 s
     - 10 s
     - 615.2
     - 6.6
     - 931.4
     - 12.1
   * - make -k synth-units
     - pk_regs
     - 15,586
     - 2,342
     - 69 s
     - 48 s
     - 580.0
     - 27.3
     - 902.3
     - 21.7

No path fails at either corner. The worst path of the block is the APB read
from paddr to prdata. The worst path of every unit run starts or ends at a
port, because a unit's ports carry the block budgets of 900 ps. Inside the
block the worst register-to-register paths of each unit, from the same make
synth run, are:

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - WC slack
     - levels
     - logic
   * - pk_seq
     - u_dfe.dec_error
     - u_seq.u_mse.seq_mse
     - 1469.1
     - 30
     - 12 x 12 square, 33-bit add, right shift by 4 to 8, hold mux
   * - pk_ffe
     - u_ffe.ffe_tap0_prod_s3
     - u_ffe.ffe_y
     - 1486.5
     - 31
     - 30-bit add of window sum and tap 0 product, overflow test, saturation
   * - pk_mon
     - u_mon.u_recip.out_inv
     - u_mon.u_project.mon_qpart_hi_s3
     - 1490.8
     - 30
     - 24 x 12 partial product of a2 and the reciprocal
   * - pk_mon
     - u_mon.u_recip.mon_div_q
     - u_mon.u_project.mon_part_lo_s2
     - 1493.1
     - 31
     - 12 x 22 partial product of abs(a1) and rmax
   * - pk_seq
     - u_seq.budget_ticks_q
     - u_seq.budget_ticks_q
     - 1496.4
     - 33
     - increment, compare with the budget of the state, state change, clear
   * - pk_lc
     - u_lc.lc_agc_acc_q
     - u_lc.lc_prod_s1
     - 1545.0
     - 32
     - 16 x 16 AGC multiply with the gain taken from the integrator
   * - pk_dfe
     - u_dfe.dfe_term_s2
     - u_dfe.dfe_sum_s3
     - 1581.7
     - 30
     - first level of the feedback adder tree
   * - pk_regs
     - u_mon.mon_commit_act
     - u_regs.u_shadow.g_word.g_kept.word_q
     - 2120.3
     - 18
     - commit enable of the 1,320 shadow bits

Synthesis merges registers that always hold the same value, so a path can
start at a register of another unit (u_mon.u_recip.mon_div_q also stands for
u_mon.mon_rmax_new) or at an unnamed one.

Limits of these numbers
-----------------------

* The netlist has no wires and the clock is ideal. Wire load, clock skew and
  the fan-out of dp_restart, which reaches every datapath unit, will eat into
  the slack after placement, so we watch paths that keep less than
  SYN_MARGIN.
* The fast-corner XOR, XNOR and half-adder cells carry one unconditional arc
  more than their slow-corner twins, and OpenSTA warns (STA-1111) when it
  links the corners. The matching conditional arcs are used and the warnings
  do not change the result.
