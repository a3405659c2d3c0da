Known issues
============

Every unit of the block is built and runs at the top level in the five shipped
builds. The items below are what does not work yet, what was not measured and
what a reviewer should know. Tests that fail are listed in ``TOP_XFAIL`` of
``dv/mk/top.mk`` with the words of their expected errors. They run in every
``make test`` and are reported, but do not fail it as long as every error of
the run is one of those, and no checker assertion fires.

Failing tests
-------------

* tr_cursor0_slips (0_1_1 and 1_1_1) does not lock. The ch04 bank moved
  from cursor 8 to cursor 0 leaves the eye closed, so the link stays in BLIND
  and SYNC for 6,000 decisions, with the loop integrator at the I_MAX clamp
  for much of that time. Every decision matches the model and the latency is
  constant.
* tr_cursor_slips fails its lock watch on 1_1_1 (seed 94). The +200 ppm link
  locks by decision 520 after its release, and lock drops between decisions
  3,520 and 3,770, soon after the watch starts, while the MSE rises from 0.06
  to 0.22 with the phase error near -0.06 sample. Lock returns by decision
  4,270. The run is bit-exact with a latency of 48 + 16 K, so the model drops
  lock in the same place. The cause has not been analysed. On 0_1_1 (seed 85)
  the test passes.
* ec_err_switch (1_0_1, seed 79) fails its lock watch and its misadjustment
  check. The switch comes at decision 1,055 and lock at 8,784, and lock then
  falls 5 times between decisions 8,795 and 9,570 (MSE 0.251 to 0.275 against
  THR_LOCK_OFF 0.250), each time for 30 to 220 decisions. The coefficient
  misadjustment is -14.0 dB after the first lock and -13.9 dB after the gear
  changes, against the -15 dB limit of the echo tests. The run is bit-exact
  with a latency of 48 + 16 K.
* ec_err_restart (1_0_1, seed 274, ``make test_top_long``) fails the same
  way. It locks at decision 7,984, is back 260 and 224 decisions after its
  two restarts under PAM-8 data (bound 4,000), but lock falls 159 times while
  watched over 57,200 decisions and the misadjustment stays at -13.6 to
  -13.9 dB. The switch check that follows each relock also fails, because
  lock returns before the 1,024 counting decisions that the switch needs
  after a restart, so the test checks too early. The run is bit-exact with a
  latency of 48 + 16 K. It counts more errors than the testbench prints, so
  it is not in ``TOP_XFAIL`` and fails ``make test_top_long`` (outside CI).

The long runs of ``make test_top_long`` (outside CI) were run in part. Every
decision of the runs below matched the model, with a latency of 48 + 16 K:

* tr_cold_m200 and tr_cold_p200 (0_1_1, ch04) locked at decision 68,110 for
  both signs of the offset and held lock over the next 40,000 decisions.
* tr_drift (0_1_1) ran 50,754 decisions instead of its full length, with the
  FFE centroid between 9.094 and 9.156 taps against 9.156 at the end of
  TRAIN, over 22 slips.
* ec_err_cold (1_0_1) switched at decision 3,071 and locked 69,890 decisions
  after release with the far end talking from the first symbol. Lock held
  over the 500 decisions that the test watches, with an MSE of 0.015 at the
  end, and the coefficient misadjustment was -17.5 dB.
* Not run: the five tr_settle runs (which check the integrator to 20 ppm from
  decision 30,000 on), tr_cold on 1_1_1, tr_slip_tails, tr_cursor_slips on
  1_1_1, tr_cursor0_slips, ec_err_cold_fast and ec_err_cold_slow
  (1_1_1 at +/-200 ppm), ec_err_drift, the long ec_tx_faults
  with the symbol-error source, and the long ec_converge.

Missed or unmeasured targets
----------------------------

* Timing recovery does not hold the phase on the worst lines from a cold
  start (design review V1). In the float64 timing model (``make
  float_timing``) ch17, ch22 and ch33 near the requirement's noise level run
  the loop integrator to the 400 ppm clamp at 0 and -200 ppm, and ch22 also
  at +200 ppm, and TRAIN loses its reference alignment. The hold of the loop
  until the MSE shows an open eye and the error gate (TR_ANCHOR.HOLD and
  GATE) did not fix it, and the cause at -200 ppm is not found. ch04 passes at
  all three offsets. The acquisition from -200 ppm is shown at the top level
  on ch04 only.
* The loop does not hold the far end's frequency by the end of SYNC, as the
  architecture asks. In tr_cold_m200 and tr_cold_p200 the integrator stood at
  -322.0 and +144.2 ppm at the end of SYNC, and settled during TRAIN.
* TR_ANCHOR.HOLD and GATE are in the specification and the RTL, and in the
  unit test of pk_tr, but not in the reference model. The top-level timing
  tests run with both at 0 and with the loop values that came before them
  (TR_CFG 0x0001_170A, TR_GEAR 0x0001_110A, TR_ANCHOR 0x0001_0004), not with
  those of "Start-up with timing recovery". With the new values ch04 at 0 ppm
  ends at an MSE of 0.066 against 0.056 in the float64 model.
* The 20 ppm settling tolerance of the integrator is checked only by the long
  tr_settle runs, which have not been run. The short runs in CI print it.
* Accuracy of the timing builds at +200 and -200 ppm against the float64
  timing model has not been run.
* Echo canceller convergence with the far end talking from the first symbol
  is shown on 1_0_1 only (ec_err_cold above), not on 1_1_1 at +/-200 ppm. The
  drift of the echo path (ec_err_drift) has not been run.
* In ec_err_switch (1_0_1, fixed banks, a 32-decision AGC) the residual source
  reaches only -8.4 dB of coefficient misadjustment before the switch, and
  the symbol-error gears then bring it to -13.9 dB, short of the -15 dB limit,
  and lock does not hold (see "Failing tests").
* After the switch the coefficient misadjustment levels off (-17.5 dB in
  ec_err_cold, -13.6 to -14.0 dB on the fixed banks of ec_err_switch and
  ec_err_restart), because the symbol error does not see the part of the echo
  that the FFE does not pass, and that part can drift with sign noise. The
  tests check it against -15 dB. The misadjustment at the slicer is not
  measured at the top level.
* ``make convergence`` locks on ch33 at symbol 75,694 from the cold start,
  within the 150,000 symbols of the target, but drops lock once before symbol
  200,000 (after symbol 88,618 with THR_LOCK_OFF 0x4000 and after symbol
  100,361 with 0x6000), where the float64 model holds lock. The RTL sees error
  bursts that lift the 256-decision MSE above 0.375 while it averages about
  0.12. Their cause has not been analysed.
* ``make accuracy_cold`` was run on 4 of the 40 channels (ch00 to ch03, each
  within 0.05 dB of the float64 cold start).
* The convergence run on the product build 1_1_1 with echo, the far end
  talking from the first symbol and +/-200 ppm has not been run.
* The routed layout is incomplete. Of the pieces of ``make pnr_units`` only
  pk_seq_strobe, pk_mon_recip and pk_lc were routed from the current RTL,
  each with every net routed, no DRC violation and positive setup and hold
  at both corners. rst_n has its false path in a piece, so no piece times a
  recovery or removal check. pk_mon_region stops in clock tree synthesis,
  because its input registers fail hold by up to 137.6 ps once the clock tree
  is built and the flow's hold repair reaches its buffer limit. The 20 ps
  minimum input delay of the constraints does not include the clock
  insertion delay that the launching flop next to the piece would see. The
  detailed route of pk_dfe ran out of memory beside the testbench builds.
  The other pieces were not run. The logic that pk_mon, pk_ec and pk_adapt
  keep outside their submodules is in no piece.
* The whole block (build 1_1_1) was synthesized and timed without wires only,
  from main before the registered APB read, the timing anchor and the
  symbol-error canceller. It has not been placed, routed or timed with a
  clock tree, so its reset recovery and removal are not checked. The
  registered APB read has not been timed.
* ``make gate_test`` has not been run to the end, for lack of memory beside the
  layouts. ``make gate_x`` passed on a netlist from before the test-mode pin
  and the registered APB read.

Design limits
-------------

* The cold start ends about 1 dB below a warm start on ch33 (22.54 against
  23.65 dB in the float64 model at symbol 200,000), a median 1.3 dB across the
  set and up to 2.3 dB on ch09. The excess lies in FFE directions whose
  eigenvalues are near the noise floor (gain above the signal band, and
  post-cursor work the FFE took on while the DFE was held in BLIND), which
  LMS leaves only over 10^5 to 10^6 symbols.
* The far end must send at least 100,000 PRBS symbols for a cold start.
* The warm runs keep MSE_CFG.SHIFT 6 and THR_LOCK_OFF 0x4000. With them the
  warm start drops lock 12 times by symbol 200,000 on ch33 at 24 dB in the
  float64 model. The cold start uses SHIFT 8 and 0x6000.
* THR_BLIND 0x80000 gives 0.5 dB more on ch33 in the float64 model, but 18
  PRBS seeds are dropped before one holds, which risks a sync on the wrong
  shift, so it was not adopted.
* The biquad input shift TAIL_CFG.BQ_SHIFT (0 to 15) extends the range of the
  biquad state and sensitivities (design review N4). In tail_bq_shift (double
  root 0.998, zero gain) the sensitivities saturate on 871 of 1,000 symbols at
  a shift of 0 and on none at 15. A bit-exact run of the recursions on random
  PAM-8 decisions still saturates on about 70 % of symbols at a double root of
  0.999 with a shift of 15, so merged roots between about 0.998 and the default
  rmax (1 - 2^-12) remain beyond the range of the sensitivities.
* pk_ec pairs each decision with the cursor emissions of pk_tr in order. A
  decision with no emission before it would shift the half-sample bit of
  every later decision until restart.
* The echo regressor takes the sample nearest each interpolant (up to half a
  sample off) and coarse copies of the FFE taps. In the unit test 94 to 96 of
  the 96 signs match the exact path.
* A counter clears whole on a write, so counts made between a read and the
  clearing write are lost. EVENT and ALARM_CAUSE clear only the bits written
  back (design review U2).
* The unit test of pk_tr passes in its present order. With t_restart_mid run
  after t_hold_gate, so that its random restarts fall elsewhere, the checker
  assertion a_ref_formed (a decision before the cursor interpolant of its
  symbol is formed) fired once. The cause has not been investigated.
* A one-tap start with a looser PRBS mismatch limit (TRAIN_CFG.MISMATCH of 96)
  can synchronize to the wrong shift of the PRBS, so the limit must stay near
  the value the specification gives.

Verification gaps
-----------------

* A checker assertion at the top level does not fail its run. Verilator
  reports the $error and runs on (``+verilator+error+limit+1000``), and a
  run passes on its PASS line. Only the judgement of a known failure counts
  checker messages. In the runs of ``make test`` the only assertions that
  fire are the APB master checks of pk_regs_chk (access phase without a setup
  phase, address changed between setup and access) in reset_apb_edges, whose
  setup phase in the last reset cycle the specification allows.
* An interpolant that leaves the interpolator in the first cycle of a
  restart is dropped by the FFE, but its slip and its interpolator
  saturation are still counted (CNT_SLIP, CNT_SAT_TR, EVENT.SAT). The
  specification counts a slip in the cycle its interpolant leaves the
  interpolator and does not say whether a restart in that cycle drops it.
  No test places a restart there.
* The loop-clamp saturation of timing recovery reaches CNT_SAT_TR about 7
  cycles after the dec_strobe of its decision, and the reference model
  counts it at the dec_strobe. A restart inside those cycles drops the count
  in the RTL only. No test places a restart there.
* Register values without a fixed event cycle (status, counters, causes, MSE,
  SNR) are compared within the 8 cycles the specification allows, not cycle by
  cycle, and two saturations of different classes in one cycle may be counted
  in either order.
* The exact cycle of an rmax change, of an automatic restart and of the AGC
  freeze on the sample that enters DATA or FAIL is checked only coarsely at the
  top level.
* A clean-clone run of ``.ci/run`` on this 8-core machine took 45 minutes
  with an empty compiler cache, over the 30 minutes that CI aims at. The five
  top-level builds are generated one at a time, because
  Verilator takes up to 16 GB for each with coverage on, and two at once ran
  the machine out of memory.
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
* The mutant rows of logic added after the first draw (M32 to M34, M40, M41,
  M50 to M54) were chosen by hand on that logic. The rows M55 to M59 were
  drawn by ``dv/mutants/draw.sh`` from the lines of pk_regs, pk_ec and pk_tr
  changed since, and no row was drawn for the monitor's bank module, whose
  lines moved without change.

Design notes for review
-----------------------

* The FFE interpolant buffer (64 x 16 bits) and the echo coefficient store
  (192 x 24 bits) are flop arrays behind their wrappers. The FFE buffer needs
  four reads per cycle and the echo store six reads and six writes, and the
  echo store is cleared by reset, which a RAM would need a clearing sweep for.
* The SystemVerilog checkers see the shared constants at compilation-unit scope
  through ``pk_unit.vh``. The RTL includes them inside each module.
* The block is over twice the size the plan expected (272,200 cells and 27,227
  flops after synthesis of build 1_1_1). The adaptation engine, the echo
  canceller and the four banks of the monitor are the largest parts.
