Design review
=============

The architecture plan was reviewed before design by engineers who had no part
in it, from the requirements and the plan alone. Each row below is a fault that
was shown with a concrete failing case, together with the change we made and
the test or run that covers it. Rows S1 to S6 come from a second reading of the
plan and the requirements. Rows N1 to N6 come from a review of the tail
sections, adaptation, proposals, echo canceller and timing recovery sections
of the specification, made the same way before those units were merged. Rows
T1 and T2 were found later, in a reading of the echo canceller against the
requirements and in top-level runs of timing recovery. Rows U1 to U4 come from
a review of the architecture's revisions after integration (echo canceller
error, registered read, timing anchor, setup phase in reset), and rows V1 to V4
and W1 to W3 from a review of the specification of the timing loop gears and
anchor and of the echo canceller's symbol-error update, made before their
tests were written. Where the covering test does not exist yet, the row says
so, and the case is carried in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - row
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Latency counted from the newest window sample instead of the usual
       basepoint. From the usual basepoint the first chain took 32 + 38 = 70
       cycles beyond the cursor delay, 22 over the limit.
     - high
     - Usual basepoint, LAT = 48 with the budget of the specification (1 + 1 +
       3 + 36 + 4 + 3). The one-sided cubic keeps the newest sample at
       16 (K + 2) cycles after the cursor strobe, and taps 1 to 31 are summed
       before it arrives.
     - Latency checker in every top-level test, cursor_masks (K = 0, 1, 7, 16,
       31), tr_slip (slips at 200 ppm in builds 0_1_1 and 1_1_1). The latency
       of every decision also matches in tr_cursor_slips (slips of both signs
       at cursor 24) and in tr_cursor0_slips, a known failure that does not
       lock.
   * - R2
     - Region test on full-precision poles while the loop truncates them. With
       rmax = 1 - 2^-12 a projected a2 = -rmax^2 + 2^-35 passes but its
       truncation lies outside the region.
     - high
     - Banks store poles as exactly the 24-bit loop values. The region test,
       projection and retest work on those values in exact integer arithmetic.
     - test_mon (region edges at full and half rmax), the region assertion of
       pk_mon_chk on bank A, apb_commit, test_adapt (projections),
       adapt_project (the adapted pole rides rmax in project mode, cover point
       c_pole_rides_rmax). make formal (mon_region) proves that the loop values
       of A, C and G pass the exact region test for the rmax in force, at 6-bit
       poles.
   * - R3
     - FFE window shifted by a zero-advance slip, because tap 0 was "the
       newest sample in the delay line".
     - high
     - Interpolants carry running numbers and the FFE addresses its buffer by
       number. A checker asserts that tap j of symbol k is interpolant n_k - j.
     - test_ffe (16, 32 and 48-cycle spacing, early interpolants), tap-number
       assertion of pk_ffe_chk, test_adapt (slips at 16 and 48-cycle spacing),
       test_tr (slips of both signs at the step limit), tr_slip in builds 0_1_1
       and 1_1_1 with the assertion on. tr_cursor_slips places slips
       between the cursor and the newest tap at cursor 24 in builds 0_1_1 and
       1_1_1 (a known failure on lock in 1_1_1).
   * - R4
     - A level-sensitive MSE rollback re-arms every few symbols from reset or
       after an impulse burst, so lock never returns and a waiting commit hangs.
     - high
     - The MSE cause acts only when armed by a lock, on an upward crossing, with
       a valid snapshot, and is blocked during the hold after a rollback.
     - test_seq (MSE cause), bank_rollback_mse, bank_relock.
   * - R5
     - The lagging MSE lets a bank that has just gone bad be snapshotted and
       later restored forever.
     - high
     - Candidate bank C is promoted to G only after the MSE has stayed low for
       max(SNAP_COUNT, 4 * 2^m) decisions after C was taken. An armed rollback
       discards C.
     - test_mon (snapshot promotion and discard), bank_rollback_cmd (a commit after the snapshot, then a rollback restores the snapshot bank).
   * - R6
     - Clearing the tail states at a rollback leaves about 0.49 rms of
       uncancelled ISI for 2,000 symbols with a pole near rmax.
     - high
     - Tail states are kept through a rollback. Only a section whose own
       saturation armed it is cleared.
     - adapt_recovery and tail_sat_limit. Every decision after their
       rollbacks is compared with the reference model, which keeps the tail
       states, and tail_sat_limit clears only the saturated section.
   * - R7
     - A shadow write between the region test and the boundary lands an
       untested pole set, and a capture overwrites a waiting commit's bank.
     - high
     - From a commit request to its resolution, writes to S, a capture and a
       second commit get PSLVERR.
     - apb_commit (S writes, captures and second commits in every cycle of a pending commit), test_regs.
   * - R8
     - An rmax change applied before the banks are inside it runs the loop
       outside the region, and a G outside the new rmax can never be restored.
     - high
     - An rmax write is a bank event. A, P, C and G are projected and retested
       under the new value and applied with it at one boundary. A set that
       still fails gets zero poles.
     - test_mon (rmax projection, rmax change meeting a rollback and a capture), bank_rmax. make formal (mon_region) proves that every rmax change leaves A, C and G inside the new rmax, at 6-bit poles.
   * - R9
     - Budgets counted in symbols never run out when the strobes stop.
     - medium
     - Budgets count clock cycles through a divide-by-32 prescaler, and
       watchdogs on both strobes raise alarm causes and drop lock.
     - strobe_stop_agc, strobe_stop_data, strobe_budget, test_seq (AGC budget without decisions). make formal (seq_live) proves lock or a timeout within 32 times the sum of the budgets, with decisions and watchdogs free, at full width.
   * - S1
     - Reloading the MSE with GOOD_MSE at a rollback gives an instant false
       relock, which unblocks the MSE cause and resets the count of rollbacks
       without relock, so rollbacks repeat forever without the alarm.
     - high
     - After a rollback lock is held low and the MSE cause blocked for 4 * 2^m
       decisions. The RELOCK cause is set when lock is not back within 2,000
       decisions.
     - test_seq (rollback, hold, relock and limit), bank_rollback_cmd (lock low through the hold), bank_relock.
   * - S2
     - A rollback caused by a rejected proposal, tail saturation or command
       loads a G that was never captured and throws away the trained bank.
     - high
     - Every rollback cause needs a valid snapshot. Without one, CMD.ROLLBACK
       gets PSLVERR, a rejected proposal only returns P to A and tail
       saturation only clears its section.
     - apb_errors (CMD.ROLLBACK without a snapshot), test_mon (MSE cause,
       rejected proposal and tail request, each with and without a snapshot),
       adapt_recovery (a rejected proposal with a snapshot), tail_sat_limit
       (tail saturation without and with a snapshot). A rejected proposal
       without a snapshot is not covered at the top level.
   * - S3
     - After a +2 slip, FFE tap 1 also needs the newest sample, which the
       schedule leaves no time for.
     - high
     - The one-sided cubic rule covers the tap 1 interpolant too:
       b(n) - b(n_k - K) > K - t selects it for tap t.
     - test_tr (every interpolant value and hand-out cycle against a model of
       the one-sided rule, with slips of both signs), tr_slip in builds 0_1_1
       and 1_1_1, where the reference model applies the same rule.
       tr_cursor_slips, written for this case with cursor 24, checks that an
       interpolant takes the one-sided form (a known failure on lock in
       1_1_1). tr_cursor0_slips, the same at cursor 0, does not lock and is a
       known failure.
   * - S4
     - Lock drops on its hysteresis before the MSE reaches the rollback
       threshold, so the MSE cause never fires.
     - medium
     - The MSE cause is qualified by STATUS.ARMED, set at lock and cleared only
       by a rollback, restart or reset.
     - test_seq (MSE cause after lock released by hysteresis).
   * - S5
     - Commits and cursor changes made during restart wait for a boundary that
       never comes, and the host hangs.
     - medium
     - During restart, bank events complete as soon as their own work is done,
       and CURSOR writes apply at once.
     - bank_restart, test_mon (restart with pending requests).
   * - S6
     - A shadow write accepted while a capture is pending is silently
       overwritten by the capture.
     - medium
     - From a capture request until S has taken A, reads and writes of S get
       PSLVERR and STATUS.CAPTURE_PEND is set.
     - apb_capture (reads and writes of S during a capture), test_regs.
   * - N1
     - A snapshot taken at the boundary where an rmax change lands stores A as
       it was before the projection. With A.p1 = 0.99951 and rmax lowered to
       0.98438, C keeps 0.99951, becomes G, and a later rollback loads a pole
       outside rmax.
     - high
     - A snapshot at that boundary takes the projected A (the design already
       did, the specification now says so).
     - test_mon (rmax change meeting a snapshot take and a promote, region
       assertion on A, C and G).
   * - N2
     - The rmax change copies are taken up to 64 cycles before the boundary
       that applies them. A rollback, snapshot or proposal landing meanwhile
       is undone or left unprojected.
     - high
     - Every bank change restarts the projection, so the copies applied are
       those of the banks at the applying boundary. The change takes at most
       64 cycles after the write or the last bank change.
     - test_mon (rmax change meeting a rollback, a commit, snapshots and
       proposals within its 64 cycles).
   * - N3
     - In reject mode a rejected proposal dropped the FFE, DFE and gain words
       with the poles, so training stalled on a channel that pushes a pole
       outwards, and in DATA each rejection arms a rollback.
     - high
     - A rejected proposal lands its FFE, DFE and gain words and keeps A's
       poles. Reject mode is documented as unsuited to a pole riding the
       boundary, which needs project mode. The rollback on rejection stays,
       because the recovery target asks for the last good bank within 4
       symbols.
     - test_mon (rejections with and without a snapshot), adapt_recovery.
   * - N4
     - The biquad state (S32F16) saturates on 20 % of symbols with a double
       root at 0.998, inside the default rmax, and the biquad sensitivities
       (S32F12) are pinned at their limit near merged roots above about 0.99.
     - high
     - A programmable input shift B of the biquad (TAIL_CFG.BQ_SHIFT, 0 to
       15) moves the binary point of its state and so of its sensitivities
       down by B bits, and its output, gain update and gradient factors are
       shifted back. B = 0 is the former arithmetic. Merged roots close to
       the default rmax still exceed the range of the sensitivities, which
       the known issues list.
     - test_dfe and test_adapt (every B, bit-exact), tail_bq_shift.
   * - N5
     - With a2 at its negative bound, the projected a1 magnitude
       R + floor(a2 INV / 2^22) - 2 can be negative, so the retest fails on a
       set that a1 = 0 would fix.
     - low
     - The magnitude is clamped at zero.
     - test_mon (a2 = -rmax^2 with a1 pushed out, at several rmax).
   * - N6
     - A projected proposal clears the extra pole bits of every pole, so while
       one pole rides the boundary the others lose their sub-LSB steps.
     - low
     - A projection clears the extra bits of the poles whose word it changed
       and leaves those of the other poles.
     - test_adapt (poles that keep their extra bits through a projection),
       adapt_project.
   * - T1
     - The canceller moved every tap by sgn(r) sgn(t) times its step
       (sign-sign LMS), where the requirements ask for sign-error LMS. Under
       double talk the tap noise of sign-sign is about 1.2 dB higher at the
       same convergence speed.
     - medium
     - Each tap moves by sgn(r) t times its step, the level applied by shift
       and add in the cycle that reads the row. The echo gears are two shifts
       finer.
     - test_ec, ec_converge, ec_window, ec_tx_faults, ec_reset.
   * - T2
     - With TR_ENABLE = 1 an adapted DFE tap b1 cancels the postcursor that
       the Mueller-Muller detector measures, so the loop and the FFE drift
       together (about 4 samples in 6,000 decisions on ch04 with a phase
       offset of 0.45 sample), and a start-up phase step winds the loop
       integrator up to its clamp.
     - high
     - Replaced by the anchor of row U3. With TR_ANCHOR.EN clear, b1 and c_K
       are still held as before.
     - test_adapt (holds with the anchor off, release with it on),
       tr_acquire_phase.
   * - U1
     - Fixed per-phase signs for a symbol-error update of the echo canceller
       ignore the interpolator. With c_(K-1) = -0.6, c_K = 1 the loop gain of
       the update is +1.6 at mu = 0 and -0.22 at mu = 0.7, so the update pushes
       the echo up for mu above about 0.62. The residual source alone levels
       off at -23 dB under double talk from the first symbol.
     - high
     - The canceller switches from the residual to the sign of the symbol
       error (EC_ERR), with a regressor of the signs of the transmit levels
       filtered by the even and the odd FFE taps, taken at the sample nearest
       the cursor interpolant, and its own gears (EC_ERR_GEAR) four shifts
       finer for the delay of up to 17 symbols.
     - make float_echo (ch33, ch17 and ch27 over mu from 0 to 0.95 and at
       +/-200 ppm), test_ec (switch, regressor, slips), ec_err_switch; the
       long runs ec_err_cold, ec_err_cold_fast, ec_err_cold_slow,
       ec_err_restart and ec_err_drift (make test_top_long).
   * - U2
     - Under a registered read, a clear-on-read register would clear an event
       that lands on the setup edge: a commit refused at a boundary on the
       setup edge of a status read returns pending 1 and refused 0, and the
       refused flag is cleared.
     - high
     - No register clears on read, and a read changes no state. A read returns
       every register as of the edge that ends its setup phase, and EVENT and
       ALARM_CAUSE are cleared by writing back the value read, so a bit set at
       that edge or later stays for the next read. A counter still clears
       whole on a write (see the known issues).
     - test_regs (read, clear and event at every offset), apb_read_events.
   * - U3
     - Holding c_K and b1 does not anchor the timing loop. The detector on z
       sees (h_1 - b1) - h_(-1), the free T/2 FFE drives h_(-1) to 0 and h_1 to
       b1 at any phase, and the loop random-walks with the FFE following it.
     - medium
     - A second Mueller-Muller detector on the cursor interpolant, a fixed
       reference path, is added to the loop with the gain of TR_ANCHOR, and
       c_K and b1 adapt while it is on. Loop gears (TR_GEAR) switch from
       acquisition to tracking at the first TRAIN symbol.
     - make float_timing (ch04, long run at +200 ppm), test_tr (gears,
       anchor), tr_settle_m100, tr_settle_p100, tr_slip_tails_m200,
       tr_slip_tails_p200; tr_drift and the cold starts tr_cold_m200 and
       tr_cold_p200 in make test_top_long. The worst lines are open (V1).
   * - U4
     - A setup phase taken in the last reset cycle is never decoded, so the
       access completes with PRDATA 0 and no PSLVERR: BUILD reads 0 and an
       unmapped address reads OKAY.
     - medium
     - A flag set only by a decode outside reset. An access phase that finds
       it clear gets one wait state and is decoded in it.
     - test_regs (setup phase in the last reset cycle, setup phases around
       restart), reset_apb_edges, reset_test_mode.
   * - V1
     - With the shipped loop registers the loop loses the phase on the worst
       lines. On ch33 at 0 ppm the detector noise of the closed eye drives the
       integrator to the 400 ppm clamp in AGC, the cursor phase walks by about
       20 symbols in 40,000 decisions and TRAIN ends at an MSE of 1.7 to
       3.4 LU^2, against 0.13 LU^2 with the loop off.
     - high
     - See the known issues.
     - make float_timing on ch33; not covered at the top level.
   * - V2
     - The settling tolerance of 20 ppm holds only at 34 dB input SNR. At the
       requirement's noise level on ch04 the integrator spans 216 to 251 ppm
       at +200 ppm over decisions 20,000 to 40,000.
     - medium
     - See the known issues.
     - Not covered.
   * - V3
     - The float64 results do not show that the loop holds the far end's
       frequency before TRAIN or behaves alike for both signs, and the model
       ran only ch04 and ch27. Its tail update overflows on ch33.
     - medium
     - See the known issues.
     - Not covered.
   * - V4
     - The cold start of the timing builds names both a single cursor tap and
       the three-tap bank of the cold start registers.
     - low
     - See the known issues.
     - Not covered.
   * - W1
     - The count towards the echo switch had no stated width, start or
       comparison, so a write of EC_ERR in DATA could switch at once, never,
       or at an arbitrary later decision.
     - medium
     - The count runs only while STATE is not 0, is 14 bits wide and stops at
       the switch, and the switch comes at the first counting decision at
       which the count is at least 64 AFTER.
     - test_ec (switch), ec_err_switch.
   * - W2
     - The echo design basis switches at symbol 2,048 with an MMSE equalizer
       and ideal timing, while the block switches 1,024 decisions into BLIND
       with the blind equalizer still opening the eye.
     - medium
     - The top-level cold starts with the far end talking from the first
       symbol run the block's own start-up.
     - ec_err_cold, ec_err_cold_fast, ec_err_cold_slow (make test_top_long).
   * - W3
     - The float64 runs cited for the step of the symbol-error source do not
       isolate the delay: gears 4, 6 and 8 fail and gears 8, 10 and 12 pass
       both with and without it.
     - low
     - Not fixed. The gears were chosen by the runs, and the 0.09 factor of
       the delay is a bound from theory (2 sin(pi / 70) for 17 symbols).
     - make float_echo.
