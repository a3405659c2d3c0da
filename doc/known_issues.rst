Known issues
============

Every unit of the block is built and runs at the top level in the five shipped
builds. The items below are what does not work yet, what was not measured and
what a reviewer should know. Tests that fail are listed in ``TOP_XFAIL`` of
``dv/mk/top.mk``: they run in every ``make test`` and are reported, but do not
fail it.

Failing tests
-------------

Four top-level runs of timing recovery fail, all at -200 ppm or with slips
at plus and minus 200 ppm. Every decision, soft value and error of these runs
matches the reference model, and the latency checker sees the same constant
as in every other run. They fail on the tests' own lock and integrator checks,
because the loop pulls in too slowly at 200 ppm:

* tr_acquire_slow (0_1_1 and 1_1_1). At -200 ppm the link locks early
  (decision 451 on 0_1_1) while the loop integrator has reached only about
  -40 ppm, and the integrator then moves with a time constant of about 512
  decisions (KP 10, KI 19), so it stands at -64.7 ppm when the test checks it.
  The test follows the former start-up (KI of 31 until SYNC, then 19, and no
  FFE update before TRAIN), with which the loop cannot hold the far end's
  frequency by the end of SYNC, because SYNC lasts about 31 decisions (at
  most about 270). Once the FFE adapts it absorbs part of the phase error, and
  the integrator moves only with what is left. A KI of 17 made tr_slip fail,
  and holding the FFE fixed until DATA took the integrator to -186 ppm but
  lost lock at decision 2,392.
* tr_cursor_slips (0_1_1 and 1_1_1). At -200 ppm the phase error grows to
  about 0.15 sample while the integrator crawls, and lock drops (cycle 34,948
  on 1_1_1). With cursor 0 the link does not get past SYNC.

The cause of the difference between the two signs and its fix, the loop gears
and the reference-path anchor of the timing loop, are in the specification
("Loop gears", "Anchor" and "Start-up with timing recovery") and in the RTL.
With TR_GEAR and TR_ANCHOR at their reset values the loop behaves as before,
so these tests, which still follow the former start-up, fail as before. They
wait for the reference model of the gears and the anchor and for their
rewrite to the new start-up.

An error offset after lock that came with runs of equal training symbols, and
dropped lock in tr_slip and tr_acquire_fast, was the test set-up. The timing
tests left the long-tail sections off while the fixed banks were designed
with them, so the baseline-wander correction alone met the channel's long
tails and transformer high-pass. The tests now enable the three sections from
N = 16, and tr_slip (both builds) and tr_acquire_fast on 1_1_1 pass.

The long runs of ``make test_top_long`` (outside CI) were run in part:

* ec_converge (1_0_1, seed 171) fails. Under double talk from the first symbol
  the canceller misadjustment levels off at -23.0 dB from decision 58,000 on
  (-22.5 dB with the former sign-sign update), and the hand-over needs about
  -30 dB, so the link stays in TRAIN. Model and RTL agree. The span is not the
  limit: the echo beyond the 96 taps is 62 to 65 dB below the echo. The cause
  is the sign of the raw residual while the far end sends the two-level
  training. On one T/2 phase its eye is open (only 1 sample in 10,000 lies
  within 0.02 of zero), so the far end alone decides the sign of the residual
  and the update barely pulls toward the echo path, whatever the step. A
  float64 sign-error model of the same set-up levels off at -22.7 dB, and at
  -33 dB with a Gaussian or PAM-8 far end of equal power. A silent lead-in, as
  the CI run uses, reaches -42 dB. Taking the sign from the equalizer error, or
  training in PAM-8, would remove the floor.
* ec_tx_faults (1_0_1, seed 173) passed on the sign-sign build and has not
  been run with the sign-error update. tr_acquire_fast (0_1_1, seed 182)
  passed. tr_drift (0_1_1, seed 186) kept the FFE tap centroid between 9.137
  and 9.156 taps and the cursor word fixed over 101,000 decisions and 79 slips,
  but was stopped before its verdict. The other long runs were not run.

Missed or unmeasured targets
----------------------------

* Echo canceller convergence from reset under double talk, followed by the
  start-up to lock, is not shown. ec_converge in CI lets the far end stay
  silent for 3,000 decisions before it starts, and the long run under double
  talk throughout does not lock (above).
* Timing recovery acquisition from -200 ppm, and the slips between the cursor
  and the newest tap at 200 ppm, are not shown (the failing runs above).
  Acquisition from a phase offset (tr_acquire_phase, build 0_1_1), from
  +200 ppm (tr_acquire_fast) and slips at full ppm with the tail sections on
  (tr_slip) pass, the last two in both timing builds.
* The routed layout is incomplete. Of the pieces of ``make pnr_units``, only
  those in the table of the physical design notes were routed, with every net
  routed, no DRC violation and positive slack at both corners. pk_mon_region
  stops in clock tree synthesis, because its input registers fail hold by up
  to 127.6 ps once the clock tree is built and the flow's hold repair reaches
  its buffer limit. The 20 ps minimum input delay of the constraints does not
  include the clock insertion delay that the launching flop next to the piece
  would see. pk_dfe and pk_ffe were positive at both corners after global
  route, but the detailed route of pk_dfe was killed twice when the machine ran
  out of memory, and that of pk_ffe was not started. The other pieces were
  still running or not run. The logic that pk_mon, pk_ec and pk_adapt keep outside their
  submodules is in no piece.
* The whole block (build 1_1_1, main at 51dfa12) was synthesized and timed
  without wires only (``make synth_sta``), with no failing path. It has not
  been placed, routed or timed with a clock tree, so its reset recovery and
  removal are not checked.
* ``make gate_test`` has not been run to the end, for lack of memory beside the
  layouts. ``make gate_x`` passed on the netlist of main at 51dfa12, before
  the test-mode pin and the registered APB read.

Design limits
-------------

* The cold start reaches lock on ch33 within the 150,000 symbols of the
  target, but after the first lock the MSE stays near the lock thresholds
  (21.19 dB against about 24 dB after a warm start at the same noise), so lock
  drops and returns. The float64 model shows 11 lock drops by symbol 100,000
  and 32 by 150,000, and 362 symbol errors in the 10,000-symbol window. The far
  end must send the PRBS for about 76,000 symbols. The cold start is measured
  in RTL on ch33 (seeds 133 and 134) and ch04 only.
* The biquad input shift TAIL_CFG.BQ_SHIFT (0 to 15) extends the range of the
  biquad state and sensitivities (design review N4). In tail_bq_shift (double
  root 0.998, zero gain) the sensitivities saturate on 871 of 1,000 symbols at
  a shift of 0 and on none at 15. A bit-exact run of the recursions on random
  PAM-8 decisions still saturates on about 70 % of symbols at a double root of
  0.999 with a shift of 15, so merged roots between about 0.998 and the default
  rmax (1 - 2^-12) remain beyond the range of the sensitivities.
* The cold start of the timing builds with every tap adapting (TR_GEAR and
  TR_ANCHOR on) is shown only in the float64 timing model (``make
  float_timing``), not yet at the top level, where the timing tests keep the
  whole DFE fixed and, without the anchor, the cursor FFE tap and b1 stay
  held. In the float64 model the loop holds the phase from BLIND on, but the
  integrator is still up to 130 ppm off at the end of SYNC and settles within
  20 ppm only after up to 26,000 decisions, where the architecture asks that
  the loop hold the far end's frequency before the FFE adapts in TRAIN. The
  acquisition gear cannot take up the offset in AGC, because the single
  cursor tap leaves the eye closed, and the blind FFE moves the zero of the
  equalized detector while it opens the eye.
* A one-tap start with a looser PRBS mismatch limit (TRAIN_CFG.MISMATCH of 96)
  can synchronize to the wrong shift of the PRBS, so the limit must stay near
  the value the specification gives.

Verification gaps
-----------------

* Register values without a fixed event cycle (status, counters, causes, MSE,
  SNR) are compared within the 8 cycles the specification allows, not cycle by
  cycle, and two saturations of different classes in one cycle may be counted
  in either order.
* The exact cycle of an rmax change, of an automatic restart and of the AGC
  freeze on the sample that enters DATA or FAIL is checked only coarsely at the
  top level.
* CI takes about 14 minutes on this 8-core machine (13 minutes 39 seconds on a
  clean clone with a placement run beside it, 83 CPU minutes), above the 10
  minutes it aims at. Most of it is the Verilator generation and C++
  compilation of the five top-level builds, which need about 5 GB each in
  Verilator and take turns for that step.
* Coverage counts what Verilator instruments. A continuous assignment
  without a conditional operator carries no point, so its logic is measured
  only through the lines and branches it feeds.
* The branches that the CI runs leave open are saturation guards of counters
  that no test runs to their end (for example the verify count of SYNC, the
  rollback count and the count of saturated tail symbols), the slot table case of the adaptation
  engine that no lane reaches, an echo window read outside the store, and an
  rmax change whose projected copy of A, C or G fails its retest and gets
  zero poles. We believe the last cannot happen since the projected a1 is
  clamped at zero (design review N5), but it is not proven. None of them is
  excluded.
* The cover points of alarm causes and saturation classes are taken at the
  unit that raises the event, so unit tests count for them as well as the
  top-level runs. A saturation class is one of the seven counters, not one of
  the ten signals of the saturation table. The slip cover points take the sign
  of a slip from the loop integrator beyond 180 ppm, not from its advance.
* Every simulation build carries coverage. It adds about 5 % to the
  compilation of a unit testbench, 15 % to the CPU time of a top-level build
  and 9 % to the CPU time of a top-level run.
* The region proof (``make formal``, mon_region) runs at 6-bit poles and a
  4-bit rmax, and it assumes the refusals of pk_regs and the proposal contract
  of pk_adapt instead of including them. A run at 8-bit poles with 6 fraction
  bits did not finish its induction within 6 minutes. The full-width
  arithmetic is covered by simulation only.
* mon_region needs about 90 s of one core. On this machine under a load of 25
  from other builds one run passed the 270 s limit and failed, so ``make
  formal`` should not share its cores with the top-level builds.
* The sequencer bound (seq_live) holds up to the first lock and for non-zero
  budgets only. After the first lock the DATA budget stops by design, and a
  zero budget has no limit.
* The mutant rows of logic added after the draw (M32 to M34, M40, M41, M50 to
  M54) were chosen by hand on that logic, not drawn by ``dv/mutants/draw.sh``.

Design notes for review
-----------------------

* The reset synchronizer has no test-mode bypass, so scan cannot control the
  asynchronous resets.
* The FFE interpolant buffer (64 x 16 bits) and the echo coefficient store
  (192 x 24 bits) are flop arrays behind their wrappers. The FFE buffer needs
  four reads per cycle and the echo store six reads and six writes, and the
  echo store is cleared by reset, which a RAM would need a clearing sweep for.
* The SystemVerilog checkers see the shared constants at compilation-unit scope
  through ``pk_unit.vh``. The RTL includes them inside each module.
* The block is over twice the size the plan expected (272,200 cells and 27,227
  flops after synthesis of build 1_1_1). The adaptation engine, the echo
  canceller and the four banks of the monitor are the largest parts.
