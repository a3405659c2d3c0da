Known issues
============

Every unit of the block is built and runs at the top level in the five shipped
builds. The items below are what does not work yet, what was not measured and
what a reviewer should know. Tests that fail are listed in ``TOP_XFAIL`` of
``dv/mk/top.mk``: they run in every ``make test`` and are reported, but do not
fail it.

Failing tests
-------------

In the last run of ``bash .ci/run`` every unit test, the short accuracy and
convergence runs and 40 of the 58 top-level runs passed, and all thirty mutants
were killed. Every decision, soft value and error of the 18 failing runs
matches the reference model. They are:

* ec_converge (1_0_1 and 1_1_1), ec_tx_faults and ec_reset. The link does not
  get past TRAIN with the canceller adapting, because of the coefficient
  precision below. Model and RTL agree.
* ec_window. One read of CNT_SAT_LC differs by one from the model, where a
  sample saturation and a symbol saturation fall in the same cycle and the
  register is compared within the 8-cycle window at an intermediate count.
* tr_acquire_phase, tr_acquire_slow, tr_slip and tr_cursor_slips (0_1_1), and
  tr_acquire_fast, tr_acquire_slow, tr_slip, tr_cursor_slips and tr_drift
  (1_1_1). The loop does not acquire or hold lock in these cases, with fixed
  banks or with the echo canceller built in. Model and RTL agree, including
  over slips of both kinds, one-sided interpolants and slips 64 interpolants
  apart. tr_acquire_fast and tr_drift pass on 0_1_1.
* adapt_recovery and adapt_commit_rollback. The tests' own checks of the
  rejection, the rollback within 4 symbols and the commit pass, but the runs
  end with fewer than the 1,000 decisions the tests require (975 and 591), so
  the lock return after recovery is not shown.
* tail_sat_limit. EVENT.SAT is set in the RTL in a cycle where the model does
  not show it yet, on the read that follows the first tail saturation.
* adapt_project. Model and RTL agree, but on this channel step the pole never
  reaches rmax, so no proposal is projected and the boundary-riding case is
  not exercised.

Missed or unmeasured targets
----------------------------

* Convergence from a single cursor tap. The blind two-level start does not
  open the eye of the long channels of the set: on ch33 the raw two-level
  decisions are 26 % wrong and the DFE locks into a self-sustaining error
  sequence. The convergence and accuracy runs therefore use a warm start, in
  which software loads the FFE and DFE words and AGC gain of the channel's
  fixed-coefficient case before restart ends. A real receiver would need its
  own channel estimate for that. The short benign channel ch04 does start from
  one cursor tap. The convergence target is counted as missed from a cold
  start.
* Accuracy over the 40-channel set (``make accuracy``, about 70 minutes on two
  jobs) has not been run. Only the short run on ch04 (``make test``) is
  measured.
* Coverage (90 % of lines and branches), the SymbiYosys proofs and the place
  and route run (``make pnr``) have not been run.
* Timing of the whole block. ``make synth`` has synthesized build 1_1_1
  (251,297 cells, 25,190 flops, about twice the plan), but its placement step,
  which gives the timing figure, had not finished. Layout has not been run.

Design limits found by review
-----------------------------

* The biquad state (S32F16) saturates on 20 % of symbols with a double root at
  0.998 and the biquad sensitivities (S32F12) sit at their limit near merged
  roots above about 0.99, although both are inside the default rmax
  (design review N4). The biquad is usable for double roots up to about 0.99.
  A programmable input shift of the biquad, with the gain shifted back, and
  scaled sensitivities would remove the limit.
* A projected proposal clears the extra pole bits of all four poles, not only
  of the projected one, so while one pole rides the boundary the others lose
  their sub-LSB steps (design review N6).
* SYNC accepts a seed of fifteen zeros, which is a fixed point of the PRBS
  generator. A receiver whose decisions are stuck negative then verifies the
  seed, trains on a constant reference and can lock on garbage. Seeding should
  restart on an all-zero seed.
* The echo coefficients are S16F15 and every update moves all 96 taps of a
  phase by at least one LSB. Under double talk this leaves about 0.03 rms of
  residual echo noise against a far end of about 0.1 rms, so the echo builds
  do not get past TRAIN with adaptation on. Extra fraction bits in the store,
  with the estimate using the upper 16 bits, are the proposed fix.
* The Mueller-Muller detector works on z after the DFE. Acquisition from a
  large phase offset with fixed banks runs the loop to its integrator clamp,
  and no loop shifts were found that acquire every case of the timing tests.

Verification gaps
-----------------

* Register values without a fixed event cycle (status, counters, causes, MSE,
  SNR) are compared within the 8 cycles the specification allows, not cycle by
  cycle, and two saturations of different classes in one cycle may be counted
  in either order.
* The exact cycle of an rmax change, of an automatic restart and of the AGC
  freeze on the sample that enters DATA or FAIL is checked only coarsely at the
  top level.
* CI takes far longer than the ten minutes it aims at. The five top-level
  builds of the testbench each need about 5 GB in Verilator and several
  minutes of C++ compilation, so they are generated one at a time and compiled
  side by side, and the thirty mutants each rebuild a unit testbench.

Design notes for review
-----------------------

* The reset synchronizer has no test-mode bypass, so scan cannot control the
  asynchronous resets.
* The FFE interpolant buffer (64 x 16 bits) and the echo coefficient store
  (192 x 16 bits) are flop arrays behind their wrappers. The FFE buffer needs
  four reads per cycle and the echo store six reads and six writes, and the
  echo store is cleared by reset, which a RAM would need a clearing sweep for.
* The SystemVerilog checkers see the shared constants at compilation-unit scope
  through ``pk_unit.vh``. The RTL includes them inside each module.
* The block is about twice the size the plan expected (see the timing item
  above). The adaptation engine, the echo canceller and the four banks of the
  monitor are the largest parts.
