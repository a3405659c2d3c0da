Verification
============

The block is verified at two levels. The hardest units have testbenches of
their own, and the whole block runs against one bit-exact reference model. Both
levels run with assertions on, fixed seeds and random initial state
(``+verilator+rand+reset+2``), and every testbench has a cycle watchdog. The
reference model and the top-level tests are written from the interface
specification alone, without reading the RTL. Where model and RTL disagreed,
the specification decided which was fixed.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - part
     - file
     - contents
   * - reference model
     - dv/model/pk_ref_pkg.sv, dv/model/pk_ref_adapt.svh
     - per-symbol bit-exact model of the shipped builds: strobe supervisor,
       line conditioner, matched delay, FFE, DFE and slicer, tail sections,
       adaptation engine with proposals, sequencer, MSE and SNR, lock, bank
       rules with the exact region test, and the register map
   * - echo canceller model
     - dv/model/pk_ref_ec.svh
     - transmit strobe supervisor and watchdog, estimate from the upper 16
       bits of the S24F23 coefficients and residual, the sign-error update
       tap group by tap group with its gears, saturation counts, window reads
       and writes landing at transmit boundaries, restart cutting an update
       short
   * - timing recovery model
     - dv/model/pk_ref_tr.svh
     - NCO with slips and the slip spacing rule, both interpolator forms under
       the one-sided rule, the Mueller-Muller detectors on the loop value and
       on the cursor interpolant (anchor), PI loop with the acquisition and
       tracking gears and the decision delay of the step, the c_K and b1
       holds while the anchor is off, CNT_SLIP, CNT_SAT_TR and TR_STATUS, the
       cursor basepoint of every symbol for the latency checker
   * - top testbench
     - dv/tb/pk_tb_top.sv, dv/tb/pk_tb_lib.svh
     - clock, reset, scoreboard of every decision, hold check of the
       decision ports, latency checker, cycle watchdog, test selection by
       ``+TEST``
   * - APB master
     - dv/tb/pk_apb_bfm.sv
     - reads, writes and expected errors, idle cycles and back-to-back
       transfers, pready and pslverr checks
   * - local transmitter
     - dv/tb/pk_tx_bfm.sv
     - tx_strobe and tx_symbol on the 32-cycle grid
   * - channel
     - dv/tb/pk_channel_bfm.sv
     - far-end transmitter (training PRBS, then PAM-8), long-line pulse
       response with exact exponential tails, near-end echo, transformer
       high-pass, AWGN, impulse bursts, sampling phase and ppm offset, 12-bit
       ADC, strobe faults on command
   * - channel set
     - dv/python/pk_channels.py
     - 40 generated channels in dv/tests/cases/channels/, worst channel named
       in its index
   * - float64 model
     - dv/python/pk_float_model.py
     - the same structure in float64 (tails with scipy.signal.lfilter),
       MMSE coefficients quantized to bank words in dv/tests/cases/coefs/
   * - adaptive float64 model
     - dv/python/pk_float_adapt.py
     - the adaptive start-up and tracking of the same structure in float64,
       converged SNR and lock time per channel in dv/tests/cases/adapt/,
       with the start-up configuration the tests program
   * - checkers
     - dv/chk/
     - one bound checker per unit, concurrent assertions on handshakes,
       schedules, saturation counting and bank changes

The latency checker records the strobe cycle of every ADC sample and checks
every decision against 48 + 16 K cycles after the strobe of its cursor
sample, in every top-level test. With timing recovery the cursor basepoint
follows the loop, so the model names its strobe cycle for each symbol. Every
test prints the range of latencies it saw, which is 48 in every build.

The testbench is built once per configuration, named EC_ENABLE, TR_ENABLE and
BIQUAD_ENABLE (``0_0_1``, ``0_0_0``, ``1_0_1``, ``0_1_1``, ``1_1_1``), each in
its own folder under ``build/top``. A build that fails only fails its own
tests. ``make model_one CONFIG=1_0_1 TEST=ec_converge`` builds the testbench
with the model standing in for the design (``PK_MODEL_ONLY``), so tests and
model can be run before the RTL of a unit exists. That run checks the tests'
own conditions (lock, slips, misadjustment, drift), never the design.

The echo and timing tests take their link settings (canceller gears,
training lengths, echo level, loop shifts, equalizer adaptation, noise) from
``dv/tests/cases/link.txt``, and a plusarg of the same name in capitals
(``+TR_KP=10``) overrides a setting for one run.

Under double talk the far-end signal mostly decides the sign of the raw
residual, so the residual source levels off near -23 dB of misadjustment,
short of the -30 dB that the hand-over needs at an echo 9 dB above the far
end. The ec_err tests therefore program the error source switch of the
specification (EC_ERR with STATE 2 and AFTER 16, EC_ERR_GEAR 0x0E02_CA80), so
the canceller adapts on the symbol error from 1,024 decisions into BLIND.
ec_converge keeps the residual source throughout and starts the far end
after a silent lead-in. ec_converge and the ec_err tests start the canceller
from zero. The other echo tests and the timing tests in echo builds load the
channel's echo path into the window during restart, as software that keeps
its echo estimate across a restart would, and adapt in the tracking gear.

The misadjustment that the echo tests print and check is that of the
coefficients against the channel's echo path (the best of three strobe
alignments). After the switch it stays near where the residual source left
it, because the symbol error does not see the part of the echo that the FFE
does not pass to the slicer. The tests check it against -15 dB
(``ec_mis_limit``). The misadjustment at the slicer, which the hand-over
depends on, is not computed at the top level, so lock stands for it. The
ec_err tests print it every ``ec_trace`` decisions with the MSE, the
sequencer state and the source in force. For the drift runs the channel BFM
lengthens the echo path by a fraction of a cycle (``set_echo_delay``), blending
the echo of the two whole delays around it.

The timing tests follow the start-up of "Start-up with timing recovery" in
the interface specification. TR_CFG, TR_GEAR and TR_ANCHOR take the values of
that start-up (tracking KP 10 and KI 23, acquisition KP 10 and KI 17 through
SYNC, anchor on with S = 4) during restart, and nothing is written after the
release. With the anchor on, c_K and b1 adapt like every other tap.

Most timing tests start from the channel's fixed bank. A fixed FFE bank
equalizes only near the interpolator fraction it was computed for, and a
frequency offset sweeps that fraction, so the FFE and DFE adapt in TRAIN and
track in DATA (``tr_adapt_cfg``). tr_slip_tails and tr_drift adapt every
group. The tests enable the three tail sections from N = 16 (``tr_tails``),
as the coefficient cases were designed. tr_cold starts from the cold start of
the specification (``dv/tests/cases/adapt/startup_cold.txt``) with the three
loop registers added, and reads no coefficient case. Every ``tr_trace``
decisions the timing tests print the MSE, the integrator and the sampling
phase of the newest interpolant against the instants the fixed bank was made
for.

The same testbench also builds without the design (``make test_model``, or
``make test_model_one TEST=name``). The model then drives the ports just after
each clock edge, so a test runs against the model alone. This is how we check
that the model converges and that a test reaches the case it is written for
before the design has the feature. Only the latency checker and the tests' own
expectations can fail in this mode. The adaptation tests take register
overrides on the command line (``+OVR0=0b0:00002108``), so other settings can be
tried without a rebuild.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - target
     - unit
     - what it drives
   * - test_ffe
     - pk_ffe
     - symbols at 16, 32 and 48-cycle spacing, early interpolants, bank
       changes right after each window, masks, saturation, restarts in traffic
   * - test_dfe
     - pk_dfe
     - all three modes with a PRBS reference, spacing 16, 32 and 48, masks,
       tail sections with poles inside, on and outside the stable region,
       every start count, enables, SAT_LIMIT reached and not reached,
       saturation of q, z and e, restarts in traffic, with and without the
       biquad
   * - test_lc
     - pk_lc, pk_ec_bypass, pk_tr_bypass
     - AGC gears, freeze, gain writes, BLW timing rule, saturation, cursor
       emission rule, restarts
   * - test_adapt
     - pk_adapt, the pk_ffe read port
     - every group in every sequencer state, gear changes, start counts,
       freeze and hold, slips at 16 and 48-cycle spacing, rollback drops and
       sensitivity clears, section clears, takes, projections, rejects,
       commits and rmax changes with the extra pole bits kept or cleared,
       saturation of words, E, sigma, alpha and h, the biquad at a repeated
       root and splitting again, restarts and a reset in mid-update, in the
       builds TR_ENABLE/BIQUAD_ENABLE 0/1, 0/0 and 1/1 against a per-symbol
       model in the testbench
   * - test_ec
     - pk_ec, pk_ec_store
     - every residual and every stored coefficient against an integer model
       of the specification, convergence on an echo through a short FIR with
       far-end double talk, window writes and reads at every offset from a
       transmit boundary and landing with the update of their own tap, freeze,
       gear changes over every step shift, missing samples and symbols,
       saturation of residuals and of single rows from taps at full scale,
       restart and rst_n in traffic with an access in the first cycle after
       each; then, in an EC_ENABLE = 1 top, the window and EC_CFG through the
       APB slave (bounds, 24-bit words read sign-extended, PSLVERR while a
       write is pending, CNT_SAT_EC)
   * - test_mon
     - pk_mon
     - commits on every edge of the region, captures, snapshots, rollbacks by
       command, MSE and tail saturation, requests meeting at one boundary, rmax
       changes with projection, restart with pending requests, adaptation
       proposals that pass, are projected, fail their retest or are rejected,
       with and without a snapshot, proposals meeting every higher event,
       random soak
   * - test_tr
     - pk_tr
     - every interpolant value, number and hand-out cycle, every pre and fin
       strobe and every slip against a model of the specification: fixed
       fractions, the matched-delay case, 400 ppm drifts both ways, random loop
       input at the step limit with slips of both signs, acquisition of
       +/-200 ppm from a sampled PAM-2 signal, restarts and a reset in traffic
   * - test_regs
     - pk_regs
     - reset values and access of every register, every PSLVERR case,
       back-to-back accesses, RW1C races, counters, capture copy, the echo
       coefficient window, builds 0_0_1, 0_0_0 and 1_0_1
   * - test_seq
     - pk_seq, pk_seq_strobe
     - strobe grid faults and watchdogs, the walk through the states, PRBS
       verification, budgets with and without auto restart, rollback hold,
       relock timer and limit, the MSE cause
   * - channel_test
     - channel BFM
     - 200 noise-free samples against the Python channel model

Top-level tests
---------------

Every top-level test compares each decision, soft value and error with the
model and checks its latency. In every cycle without dec_strobe the testbench
also checks that dec_symbol, dec_soft and dec_error keep their value, except
that a restart clears them to zero at the edge that ends its first cycle.
After an automatic restart the clear is accepted up to 8 cycles late, because
the model does not place every automatic restart to the cycle. Register reads
that the specification lets follow their events within 8 cycles are compared
with the model's values over those cycles. A counter may also read any value
inside one step of the model, because a sample saturation and a symbol
saturation of one class in the same cycle both count and may reach the
register in different cycles. The list in ``dv/mk/top.mk`` names the build of
each run. ``make test_top_long`` runs the long versions of the echo and timing
tests (``+LEN=20``), outside the per-landing run.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - main_clean, main_noise, main_impulse, main_agc, main_saturate
     - fixed coefficients from the float64 model on channels of the set, from
       restart release through AGC, BLIND, SYNC, TRAIN and DATA to lock, with
       noise, impulse bursts, the running AGC and saturating inputs
   * - cursor_masks
     - several cursor positions (0 to 31) and tap masks, one latency constant
   * - apb_regs, apb_errors
     - reset values and access of every register, every PSLVERR case
   * - apb_commit, apb_capture
     - commits and captures landing at the boundary the specification gives,
       and accesses in every cycle while a request is pending
   * - reset_hard, reset_soft
     - rst_n alone and restart alone in mid-traffic, with an APB access and an
       ADC strobe in the first cycle after each
   * - reset_dec_hold
     - restarts whose first cycle is the cycle of the next dec_strobe on the
       32-cycle symbol grid: six CTRL.RESTART writes with the access phase in
       the cycle before, then internal restarts from a short AGC budget under
       CTRL.AUTO_RESTART at three cursors, with channel and random banks. The
       decision ports must still show the last emitted symbol in that cycle.
       The test fails unless every write and every auto restart round met
       such a cycle
   * - strobe_offgrid, strobe_missing, strobe_stop_data, strobe_stop_agc, strobe_budget
     - off-grid and missing strobes, stopped strobes in AGC and in DATA,
       watchdogs, counters, alarm, lock drop and budget expiry
   * - strobe_budget_states
     - a SYNC budget too short for the PRBS checks, which ends in FAIL, then a
       DATA budget without lock under auto restart, which starts again in AGC
   * - bank_restart
     - commits, captures and cursor writes while restart is held
   * - bank_rollback_cmd, bank_rollback_mse, bank_relock
     - snapshot, rollback by command and by the MSE cause, the hold after a
       rollback and relock
   * - bank_rmax
     - rmax changes that project the active bank
   * - ec_converge
     - the canceller from zero coefficients with the echo 9 dB above the far
       end, through the hardware gears to lock with fixed equalizer banks
       (the short run with a silent far end for a lead-in, the long run
       under double talk throughout), misadjustment against the channel's
       echo path in the tracking gear, freeze, resumed gears and a cleared
       enable
   * - ec_window
     - window writes and reads at every offset from a transmit strobe while
       the canceller tracks, writes meeting a pending write, the window edges,
       full-scale writes and reads during restart
   * - ec_tx_faults
     - off-grid, missing and stopped transmit strobes while the canceller
       tracks, the watchdog dropping lock, strobes back on and off the grid,
       then a restart on the new transmit phase with lock held and the
       misadjustment checked (the long run with the switch to the
       symbol error)
   * - ec_reset
     - rst_n alone and restart alone in mid-traffic, with a window access and
       a transmit strobe in the first cycle after each (that restart starts
       on an odd far-end sample, so the bank and cursor move by one
       interpolant), then a restart released at an ADC strobe
   * - ec_err_switch
     - fixed equalizer banks, the canceller from zero and the far end talking
       from the first symbol, the switch to the symbol error after 1,024
       decisions of BLIND and on, lock, then freeze, an EC_ERR write of zero
       after the switch, a cleared enable and other symbol-error gears with
       lock watched
   * - ec_err_cold, ec_err_cold_fast, ec_err_cold_slow (long)
     - the cold start of the specification with the far end talking from the
       first symbol (100,000 symbols of two-level PRBS, then data), every
       group adapting, the canceller from zero with the switch, to lock
       within 150,000 symbols, on 1_0_1 and on 1_1_1 at +200 and -200 ppm
       with the timing start-up of the specification
   * - ec_err_restart (long)
     - after the switch and lock of ec_err_switch, two restarts of the local
       end while the far end sends PAM-8 data, each back to lock within 4,000
       decisions of the release (the far end starts a new training burst at
       the release, and software moves the residual source to the tracking
       gear and keeps the echo estimate)
   * - ec_err_drift (long)
     - after the cold start of ec_err_cold, the hybrid gain up by 8 % and the
       echo delay by 4 cycles (0.1 % and 0.05 cycle a step) over 16,000
       decisions of DATA, with lock watched
   * - tr_acquire_phase, tr_acquire_fast, tr_acquire_slow
     - acquisition to lock from a sampling phase offset and from +200 and
       -200 ppm, with the integrator printed (held to 20 ppm in runs of
       30,000 decisions)
   * - tr_settle_m200, tr_settle_m100, tr_settle_0, tr_settle_p100, tr_settle_p200
     - acquisition from -200 to +200 ppm, each from a far-end phase drawn
       from the seed, to lock, then the integrator within 20 ppm of the offset
       from decision 30,000 on (long run). The short run stops at 6,000
       decisions and prints the figures only
   * - tr_cold_m200, tr_cold_p200
     - a cold start at -200 and +200 ppm with every group adapting, to lock
       within 150,000 symbols, then lock held to the end of the run
   * - tr_slip
     - slips at full ppm after lock, bit-exact, with lock held and the latency
       checked on every decision
   * - tr_slip_tails_m200, tr_slip_tails_p200
     - slips of advance 2 (-200 ppm) and of advance 0 (+200 ppm) after every
       group, tails included, has adapted for 3,000 decisions past lock, with
       lock held
   * - tr_cursor_slips
     - slips of both kinds between the cursor and the newest tap at cursor 24,
       at -200 ppm and, after a restart, at +200 ppm, with lock held from
       3,000 decisions after lock and at least one interpolant in the
       one-sided form
   * - tr_cursor0_slips
     - lock at cursor 0 and +200 ppm within 6,000 decisions, then a slip of
       advance 0, where a zero advance between tap 1 and tap 0 makes tap 1
       one-sided
   * - tr_gear_len
     - acquisition from -100 ppm with an acquisition gear of 768 decisions
       (TR_GEAR.LEN = 12) and the anchor at S = 2
   * - tr_hold
     - the anchor and the gears off with every group adapting: c_K and b1
       keep their committed words while the taps next to the cursor adapt
   * - tr_drift
     - a run at +200 ppm with every group adapting, the FFE read by capture
       at the end of TRAIN and every 2,500 decisions, its energy centroid
       within 0.5 tap of the value at the end of TRAIN
   * - adapt_startup
     - blind start on a benign channel from a single cursor tap committed
       during restart: AGC, two-level BLIND adaptation, PRBS synchronization,
       TRAIN with the tail gains and then the poles, hand-over, lock and
       tracking in DATA, with the adapted bank read back by captures
   * - tails_fixed
     - float64 banks with their tail gains and poles on the worst channel,
       section enables and start counts changed around every boundary offset
   * - adapt_recovery
     - the transformer corner of the channel steps down (case
       ch04_hp300), pole tracking in reject mode drives the first pole past a
       low rmax, the proposal is rejected at its boundary, the snapshot bank
       lands at the next one and lock returns within 2,000 decisions
   * - adapt_project
     - the same channel in project mode, so the adapted pole rides rmax
   * - adapt_biquad_merge
     - biquad poles committed at a repeated real root, next to it as a complex
       pair and as distinct real roots, each adapted from there
   * - adapt_impulse_handover
     - an impulse burst in the last symbols of TRAIN, with the freeze on
   * - adapt_commit_rollback
     - a commit written while the rollback of a rejected proposal is armed,
       which resolves one boundary after the rollback
   * - tail_sat_limit
     - a biquad with a repeated root close to one and no gain, whose state
       reaches TAIL_CFG.SAT_LIMIT, first without a snapshot and then with one,
       which rolls back at the next boundary
   * - adapt_freeze, adapt_gears
     - impulse bursts against FREEZE.THR and FREEZE.HOLD, and short gear tables
       with a gear of zero length, with every group adapting
   * - adapt_startup_inverted
     - a cold start with the cursor tap upside down, so the first PRBS seed
       is dropped, SYNC locks on the inverted polarity and TRAIN turns the
       tap over
   * - tail_bq_shift
     - a biquad with a double root at 0.998 and no output, at biquad input
       shifts 0 and 15, then the gains and poles adapting at shift 15

Each timing run prints a RESULT line with its figures: the decision of lock,
the end of SYNC and the integrator there, the decision from which the
integrator stays within 20 ppm, its range at the end, the slips and, for
tr_drift, the centroid range.

Timing recovery runs
~~~~~~~~~~~~~~~~~~~~

We ran the timing tests on the RTL of the loop gears and the anchor, before
the latest echo canceller and monitor changes were merged. Every decision of
every run below was bit-exact against the reference model, and every latency
was 48 + 16 K cycles. Decisions are counted from restart release, and the
integrator is read as the far end's offset in ppm.

.. list-table::
   :header-rows: 1

   * - run (build, seed)
     - lock at decision
     - integrator at the end of SYNC
     - integrator at the end of the run
     - verdict
   * - tr_acquire_slow (0_1_1, 83), -200 ppm
     - 404
     - -144.3 ppm
     - -160.6 to -149.1 ppm over decisions 2,000 to 3,000
     - pass
   * - tr_acquire_slow (1_1_1, 92), -200 ppm
     - 409
     - -119.3 ppm
     - -143.2 to -130.2 ppm over decisions 2,000 to 3,000
     - pass
   * - tr_acquire_fast (0_1_1, 82), +200 ppm
     - 1,202
     - 340.5 ppm
     - 301.3 to 314.4 ppm over decisions 2,000 to 3,000
     - pass
   * - tr_acquire_phase (0_1_1, 81), 0 ppm, phase 0.45
     - 1,515
     - 43.4 ppm
     - 30.2 to 37.5 ppm over decisions 2,000 to 3,000
     - pass
   * - tr_settle_m100 (0_1_1, 101), -100 ppm, phase 0.633
     - 1,035
     - -17.9 ppm
     - -59.7 to -48.1 ppm over decisions 4,000 to 6,000
     - pass
   * - tr_settle_p100 (0_1_1, 102), +100 ppm, phase 1.752
     - 475
     - 17.5 ppm
     - 50.1 to 57.7 ppm over decisions 4,000 to 6,000
     - pass
   * - tr_acquire_fast (1_1_1, 91), +200 ppm
     - 1,328
     - 356.9 ppm
     - 312.9 to 327.9 ppm over decisions 2,000 to 3,000
     - pass
   * - tr_gear_len (1_1_1, 98), -100 ppm, phase 0.7
     - 1,604
     - 107.4 ppm
     - -193.3 to -178.0 ppm over decisions 2,000 to 3,000
     - pass
   * - tr_cold_m200 (0_1_1, 211, ``+LEN=20``), phase 1.381
     - 68,110
     - -322.0 ppm
     - -211.8 to -190.5 ppm over the 40,000 decisions after lock
     - pass, no lock drop, 49 slips
   * - tr_cold_p200 (0_1_1, 212, ``+LEN=20``), phase 1.091
     - 68,110
     - 144.2 ppm
     - 195.5 to 223.3 ppm over the 40,000 decisions after lock
     - pass, no lock drop, 58 slips

The short runs end long before the integrator settles. With a warm start
BLIND and SYNC last about 290 decisions, so the acquisition gear ends early,
and the tracking gear (time constant 2^13 decisions) then moves the
integrator by a few ppm per thousand decisions. Their integrator is therefore
printed and not held to the tolerance. tr_gear_len, whose anchor gain is four
times the start-up value, shows the wind-up that the specification describes
for S = 2.

The slip runs held lock and latency throughout: tr_slip_tails_m200 (0_1_1,
seed 103) with 5 slips, tr_slip_tails_p200 (1_1_1, seed 104) with 6, tr_slip
(1_1_1, seed 93). tr_drift kept the FFE centroid between 9.137 and 9.156 taps
on 0_1_1 (seed 86) and between 9.133 and 9.156 taps on 1_1_1 (seed 95), from a
value of 9.156 at the end of TRAIN, over 10,000 decisions with 5 and 9 slips,
while c_K adapted. A longer tr_drift on 0_1_1 (seed 186, ``+LEN=20
+TR_DRIFT_ROUNDS=1``, 50,754 decisions and 22 slips) kept it between 9.094
and 9.156 taps. tr_hold (1_1_1, seed 97) kept c_K and b1 at their committed
words with the anchor off.

On the merged tree, tr_acquire_slow (0_1_1, seed 83) gave the same figures
and tr_hold (0_1_1, seed 97) passed.

tr_cursor_slips passed on 0_1_1 (seed 85) with 7 slips (3 of advance 2 and 4
of advance 0) and 53 one-sided interpolants. On 1_1_1 (seed 94) lock dropped
in the +200 ppm link soon after the watch started, with 9 slips and 93
one-sided interpolants. tr_cursor0_slips did not lock on either build (seeds
88 and 99) and stayed in BLIND and SYNC. All four runs were bit-exact with a
latency of 48 + 16 K. The two failures are described in the known issues.

Accuracy and convergence
------------------------

The adaptive float64 model runs the start-up of the block on every channel of
the set: AGC, BLIND on two-level decisions, PRBS synchronization, TRAIN with
the tail gains and then the poles enabled at their start counts, hand-over and
DATA with tracking. It follows the LMS updates, sensitivity recursions, gears,
freeze, region projection and delays of the interface specification in
float64, with the saturation ranges of the words but without rounding. It is
driven by the same ADC samples as the channel BFM (same far-end symbols and
noise for a given seed, echo off, phase 0, no ppm offset). The SNR is
10 log10(21 / MSE) over a fixed window of port errors.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - passes when
   * - ``make accuracy``
     - all 40 channels at the reference noise, 34,000 symbols from restart
       release, SNR over symbols 24,000 to 34,000
     - at least 36 channels within 0.5 dB of the float model and every run
       bit-exact against the reference model
   * - ``make accuracy_cold``
     - all 40 channels at the reference noise from the cold start of the
       specification, 110,000 symbols from restart release, SNR over symbols
       100,000 to 110,000
     - at least 36 channels within 0.5 dB of the float model from the same
       start, and every run bit-exact
   * - ``make convergence``
     - the worst channel (ch33) at the noise level where the float model
       reaches 24 dB from a warm start, from the cold start of the
       specification, 200,000 symbols with the SNR over symbols 190,000 to
       200,000
     - lock (MSE below THR_LOCK_ON in DATA) within 150,000 symbols of reset,
       no lock drop from then to the end, bit-exact
   * - test_accuracy_short (CI)
     - ch04, 10,000 symbols, SNR over symbols 6,000 to 10,000
     - within 0.5 dB, bit-exact
   * - test_convergence_short (CI)
     - the convergence run from a warm start with TRAIN_CFG.MIN = 4,096,
       stopped 3,000 symbols after the float model locks
     - lock within that run, bit-exact
   * - test_convergence_cold_short (CI)
     - ch04 at the reference noise from the cold start with
       TRAIN_CFG.MIN = 2,048, stopped 5,000 symbols after the float model
       locks
     - lock within that run and no lock drop after it, bit-exact

``make accuracy`` and ``make accuracy_cold`` print a table of RTL SNR, float
SNR, their difference and the verdict per channel, and name every miss.
``make convergence`` prints the lock symbol, every lock drop and the SNR of the
window beside the float model's. ``make float_tables`` rewrites the warm
tables, the convergence table and both start-up files, and
``make float_tables_cold`` the cold start-up file and every cold table.

In the last run of ``make accuracy`` all 40 channels were within 0.5 dB of the
float model (the largest difference 0.12 dB, on ch08) and every run was
bit-exact. The results of the cold runs are under "Cold start" below.

Before the adaptation engine reached the RTL we ran these tests with the
bit-exact model alone driving the ports. Its SNR was within 0.1 dB of the
float model on every run, and it locked on the same symbol:

.. list-table::
   :header-rows: 1

   * - run
     - bit-exact model
     - float model
   * - ch04, short window
     - 31.05 dB
     - 30.96 dB
   * - ch05, ch15, ch22, ch32
     - 29.89, 27.02, 25.08, 28.45 dB
     - 29.86, 27.00, 25.04, 28.45 dB
   * - ch33 short convergence, lock symbol
     - 4,691
     - 4,691
   * - ch33 convergence, lock symbol and SNR
     - 16,979 (16,987 after reset), 23.92 dB
     - 16,979, 23.99 dB

``make accuracy``, test_accuracy_short and test_convergence_short use a warm
start. Software loads the FFE and DFE words and the AGC gain of the channel's
stored fixed-coefficient case, clears the tail gains and sets the starting
poles below (``dv/tests/cases/adapt/startup.txt``). ``make convergence``,
``make accuracy_cold`` and test_convergence_cold_short start cold, with the
settings of ``dv/tests/cases/adapt/startup_cold.txt``, which are the cold
start of "Start-up" in the interface specification: a low-pass start bank of
three FFE taps and the reset AGC gain, the DFE held in BLIND and SYNC, an AGC
target above the two-level amplitude, a small gear-0 FFE step, a long TRAIN
with large steps and a 256-decision MSE average. The float64 model follows
the same start-up in each case. The warm settings are:

.. list-table::
   :header-rows: 1

   * - register
     - value
     - meaning
   * - CTRL (at release)
     - 0x000000D0
     - BLW_EN, ADAPT_EN, SNAP_EN, AGC running until DATA
   * - CURSOR
     - 0x08
     - K = 8
   * - TAIL_CFG
     - 0x00070FFF
     - all three sections enabled, N = 16, no saturation watch
   * - RMAX
     - 0x3FFC00
     - 1 - 2^-12
   * - AGC_TARGET, AGC_GAIN
     - 0x800, stored
     - mean abs(u) of 2 LU, gain of the stored case
   * - AGC_GEAR
     - 0x00200208
     - SH0 = 8 for 512 samples, then SH1 = 16
   * - AGC_LEN
     - 0x100
     - 256 decisions in AGC
   * - BLW_CFG
     - 0x0C0A
     - MU = 10, LEAK = 12
   * - MSE_CFG
     - 6
     - m = 6
   * - THR_BLIND, THR_HANDOVER
     - 0x40000, 0x04000
     - 4.0 and 0.25 LU^2
   * - THR_LOCK_ON, THR_LOCK_OFF
     - 0x02000, 0x04000
     - 0.125 and 0.25 LU^2 (22.3 and 19.2 dB)
   * - TRAIN_CFG
     - 0x00404000
     - at least 16,384 decisions in TRAIN, VERIFY = 64
   * - ADAPT_CFG
     - 0x0020083F
     - all groups, BLIND and TRACK set, GAIN_START = 8, POLE_START = 32
   * - GEAR_FFE, GEAR_DFE
     - 0x0007B9AC, 0x0008C1EE
     - shifts 12, 13, 14, 15 and 14, 15, 16, 17
   * - GEAR_GAIN, GEAR_POLE
     - 0x000A4E51, 0x000CE2F6
     - shifts 17, 18, 19, 20 and 22, 23, 24, 25
   * - GEAR_LEN
     - 0x10010020
     - gears of 2,048, 4,096 and 16,384 decisions
   * - FREEZE
     - 0x00080200
     - no proposal while abs(e) > 2.0 LU and for 8 decisions after
   * - bank words 48 to 54
     - 0, 0, 0, 0x3FAE14, 0x3CCCCD, 0x8CCCCD, 0x33D70A
     - zero gains, p1 = 0.995, p2 = 0.95, biquad double root at 0.9

The other registers keep their reset values. The far end sends 20,000 training
symbols, so hand-over (near symbol 17,000) comes before its data starts. Pole
steps of 2^-21 in gear 1 made the biquad of ch15 diverge in the float model, so
the pole gears keep a factor of two from that.

Cold start
~~~~~~~~~~

The cold start of the specification replaced one that began from a single
cursor tap. On ch33 at the convergence noise that start locked near symbol
76,000 and then settled at 21.2 dB in RTL (20.9 dB in the float model over
symbols 90,000 to 100,000), against 23.9 dB from a warm start. The MSE sat
just above THR_LOCK_ON, so lock flapped: 11 drops by symbol 100,000 and 32 by
150,000 in the float model. The float model shows the same gap as the RTL, so
it is not a fixed-point effect, and we worked in the float model.

The gap was not a matter of step sizes. Gear-3 steps like those of a warm
start left the cold SNR at 21.4 dB after 200,000 symbols, and a warm start
from the bank the cold start had reached, with the warm gears, stayed at
21.9 dB for another 200,000 symbols. A cold run of 10^6 symbols crept up to
23.2 dB. The cold start ends in a part of the coefficient space that LMS
leaves only slowly.

To find that part we fitted the bank of the same structure by least squares
to the cold run's own TRAIN symbols (40,000 to 76,000, true reference). It
reaches 24.4 dB, while the LMS bank stood at 21.8 dB. We split the excess MSE
of the LMS bank (0.078 LU^2 at the end of TRAIN) over the eigenvectors of the
regressor covariance:

* 0.0625 LU^2 lies in the 25 directions with eigenvalues below 0.1 LU^2, and
  0.015 LU^2 in the other 26.
* At the cold AGC gain (73.5) the FFE covariance has 15 eigenvalues at
  0.055 LU^2, which is (sigma G)^2, the noise above the signal band of the T/2
  FFE, against 924 LU^2 for the largest. LMS moves the bank in these
  directions with a time constant of 2^sh / 0.055 decisions, 149,000 at the
  TRAIN shift of 13 and over 10^6 in DATA. A single tap has a flat response,
  so about half of its energy lies above the band and stays there.
* The other small eigenvalues (0.012 to 0.05 LU^2) mix FFE and DFE words.
  They are the direction in which the post-cursor work of the FFE moves to
  the DFE. BLIND loads it, because the DFE is held and the FFE has to open the
  eye as a linear equalizer.

The start bank is therefore a T/2 low-pass around the cursor, and TRAIN runs
for its whole length with an FFE step of 2^-13. A step of 2^-12 diverged in
TRAIN, as the FFE power is 2,070 LU^2 at the cold gain. A bank of 0.25, 0.5
and 0.25 kept BLIND on ch16 from reaching THR_BLIND, so the bank of the
specification is 0.375, 0.75 and 0.375.
A second, independent problem was the lock rule. With MSE_CFG.SHIFT = 6 even
the warm start at this noise drops lock 12 times by symbol 200,000 in the
float model, on bursts of DFE decision errors. With SHIFT = 8 neither start
drops lock in the float model. The rows of the table below all release lock
at THR_LOCK_OFF = 0x4000.

.. list-table::
   :header-rows: 1

   * - start on ch33, float model
     - SNR, symbols 190,000 to 200,000
     - lock symbol
     - lock drops by 200,000
   * - one cursor tap, former gears, SHIFT = 6
     - 21.42 dB
     - 76,060
     - 49
   * - start bank 0.25, 0.5, 0.25
     - 22.18 dB
     - 76,238
     - 11
   * - and the present gears
     - 22.76 dB
     - 76,238
     - 4
   * - and SHIFT = 8
     - 22.64 dB
     - 78,255
     - 0
   * - start bank 0.375, 0.75, 0.375 (the cold start of the specification),
       100,000 PRBS symbols
     - 22.54 dB
     - 75,714
     - 0
   * - warm start, SHIFT = 6
     - 23.65 dB
     - 16,979
     - 12
   * - warm start, SHIFT = 8
     - 23.65 dB
     - 17,747
     - 0

These did not help, in the float model on ch33: FFE masks that leave the FFE
no post-cursor taps beyond K + 3 or K + 4 (the blind start fails or ends lower),
FFE tap leakage (no better than the low-pass start at any shift that did not
bias the in-band taps), reloading the start bank at entry to TRAIN (22.4 dB),
the freeze in DATA, the BLW loop off, the start tap moved by up to four taps,
and larger tail gain or pole steps. A THR_BLIND of 0x80000 shortens BLIND and
gave 23.1 dB, but SYNC then dropped 18 seeds before it held one, and a seed
taken from a less open eye is the failure the specification warns against
under "PRBS synchronization", so we kept 0x40000.

The first four rows of the table sent 80,000 PRBS symbols. On the set at the
reference noise, seven channels then stayed in TRAIN, because BLIND and SYNC
took so long that the hand-over fell after the far end had changed to data.
The cold runs therefore send 100,000 PRBS symbols.

The cold start still ends about 1 dB below the warm start on ch33 at symbol
200,000, and below it on the other channels of the set (see the results
below). The remaining excess is in the same small-eigenvalue directions.

Results of the cold runs:

* ``make convergence``, first run, with THR_LOCK_OFF = 0x4000: lock on symbol
  75,694 after restart release (75,702 after reset) against 75,714 for the
  float model, bit-exact, 22.45 dB over symbols 190,000 to 200,000 (float
  model 22.54 dB), and one lock drop, after symbol 88,618, so the run failed.
  After its lock the float model's M stayed below 0.172 and it made no error
  above 1 LU between symbols 85,000 and 92,000, so the RTL met a burst of
  decision errors that the float model did not. The cold start therefore
  sets THR_LOCK_OFF to 0x6000.
* ``make convergence``, second run, with THR_LOCK_OFF = 0x6000: the same lock
  symbol and SNR, bit-exact, no drop at symbol 88,618, but one lock drop
  after symbol 100,361, so the run failed again. The target of no lock drop
  from the first lock to symbol 200,000 is missed in RTL, while the float
  model holds lock. The RTL meets bursts of decision errors that lift the
  256-decision MSE above 0.375 LU^2 at an average of about 0.12 LU^2. Why
  the RTL meets them and the float model does not has not been analysed.
* test_convergence_cold_short: lock on symbol 6,808 (6,816 after reset)
  against 6,731 for the float model, no lock drop, bit-exact, passed.
* ``make accuracy_cold`` was run on ch00 to ch03 only, with
  THR_LOCK_OFF = 0x4000, which does not change the SNR of a run without a
  lock drop. All four were bit-exact, locked on symbols 69,325, 68,881,
  68,881 and 69,304, did not drop lock, and were within 0.05 dB of the float
  model (26.75, 27.82, 29.38 and 30.90 dB against 26.80, 27.81, 29.35 and
  30.90 dB). The other 36 channels were not run, so the target is not shown.
* In the float model the cold start locks on all 40 channels at the
  reference noise, the last on ch12 at symbol 94,158. Its SNR over symbols
  120,000 to 130,000 lies 0.09 to 2.34 dB (median 1.33 dB) below the warm
  accuracy table, except on ch32, where it is 0.74 dB above. With
  THR_LOCK_OFF = 0x4000 ch06 and ch10 dropped lock once each, and with 0x6000
  no channel drops lock.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Each harness
holds one unit, resets it once and then leaves every input free apart from the
assumptions listed below, so restarts, strobes and requests come at any
cycle. Yosys reads the RTL with ``read_slang``, which takes immediate
assertions only, so the harnesses state each property as one expression. The
same properties run in every simulation as concurrent SVA in the bound
checkers. A proof that ends in anything but PASS fails the target, and each
.sby file stops its engine after 270 s. The proofs run side by side, and the
times below are from one ``make formal`` run that took 85 s in all and 107 s of
CPU time, on the 8-core machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - proof
     - property
     - engine and depth
     - size
     - time
   * - mon_region
     - the poles of banks A, C and G pass the region test for the rmax in
       force, and the rmax in force lies between 0.5 and RMAX_MAX
       (a_bank_a_region, a_bank_c_region, a_bank_g_region, a_rmax_range in
       pk_mon_chk)
     - smtbmc (bitwuzla), k-induction, k = 16, unbounded
     - poles S6F4, rmax U4F4
     - 85 s
   * - mon_atomic
     - bank A changes only in the cycle after a boundary or a restart, and a
       boundary is the last cycle of a window, 7 cycles after its pre strobe
       with no later one (a_bank_a_at_boundary, a_bank_a_at_edge)
     - smtbmc (yices), k-induction, k = 4, unbounded
     - full widths
     - 29 s
   * - seq_live
     - from reset, a restart or a timeout, the sequencer locks or raises a
       timeout within 32 (B_AGC + B_BLIND + B_SYNC + B_TRAIN + B_DATA) cycles, where B are the BUDGET registers (a_lock_or_alarm in
       pk_seq_chk)
     - smtbmc (yices), k-induction, k = 4, unbounded, and a cover run that
       reaches both lock and a timeout
     - full widths, every non-zero budget
     - 29 s, cover 22 s

The region property is the test of the specification on the loop values:
\|p1\|, \|p2\| <= rmax, \|a2\| < rmax^2 and \|a1\| rmax < rmax^2 + a2, all in integers
with every product at its full width. It covers every way a pole set reaches
A: a proposal that passes, is projected or is rejected, a commit, a
rollback, an rmax change with its projected or zeroed copies, and a restart.
Only the poles are checked, because no other word bears on stability. The
proof also holds a set of invariants that make the induction close. They are
proven with the rest, and they say that the results of the commit test, the
proposal test and the projection lane belong to the set and the rmax they will
be applied with. The induction needs 16 steps, because the projection lane
counts a result only 13 cycles after the last bank load, and a shorter
induction can start inside that wait with stale results.
As a check that the proof is not vacuous, we ran it once on a copy of the RTL
whose region test passed on equality (``<=`` for ``<`` in the biquad
condition), and it failed with a counterexample of 11 cycles. An induction of
14 steps fails on the lane results.

For the sequencer the harness counts the cycles since the last reset, restart
or timeout in which lock is low and the state is not FAIL, and the proof
bounds that count. Decisions, the watchdog inputs and rollbacks are free, so
the bound holds when every strobe stops in any state. A timeout without auto
restart leaves the sequencer in FAIL, which ends the count.

What the proofs leave out:

* mon_region runs at 6-bit poles with 4 fraction bits and a 4-bit rmax
  (0.5 to 15/16) instead of S24F22 and U22F22. The monitor and its region,
  projection and reciprocal modules take these widths as parameters, which
  default to the full ones, so the proof runs the same code. The full-width
  arithmetic rests on test_mon (region edges at full and half rmax) and on
  the region assertions in every simulation.
* pk_regs is not in mon_region. Its refusals are assumed: S holds still from a
  commit request until the result, no rmax write while a commit or an rmax
  change is pending, no commit while a capture or an rmax change is pending,
  and a written rmax lies between 0.5 and RMAX_MAX. test_regs and apb_commit
  cover these refusals.
* pk_adapt is not in mon_region either. It is assumed not to write P and not to
  start a second proposal between a proposal and its boundary. pk_mon_chk
  checks both in every simulation (a_wr_before_prop, a_prop_once).
* mon_region proves the biquad build. Without the biquad, a1, a2 and gb are
  zero in every bank, which always passes.
* mon_atomic proves bank A at the port of pk_mon. That pk_ffe and pk_dfe read
  every coefficient of a symbol inside its window is checked by their own
  checkers and the bit-exact top-level tests, not proven.
* seq_live cuts out pk_seq_mse, so the MSE, its valid flag and the SNR are
  free and the bound holds whatever the MSE does. The configuration is held
  still, every budget is non-zero (a zero budget has no limit by design), and
  the restart register follows its next-cycle value, as pk_regs drives them.
* seq_live ends at the first lock. After it the DATA budget stops by design,
  and a later loss of lock is supervised by the relock count, which counts
  decisions, and by the strobe watchdogs in pk_seq_strobe. The alarm itself is
  the timeout event. pk_regs turns it into a sticky cause, which strobe_budget
  and test_regs check.

Coverage
--------

Every simulation build of the RTL is compiled with Verilator's line and user
coverage (``--coverage-line --coverage-user``): the five top-level builds and
every unit testbench. Each CI run writes its own database next to its log.
``make coverage`` merges them with ``verilator_coverage``, writes the annotated
RTL to ``build/coverage/annotated`` and the report to
``build/coverage/report.txt``, which ``dv/coverage/pk_coverage.py`` reads from
the lcov file that ``verilator_coverage --write-info`` makes. ``COVERAGE=0``
builds without coverage, as the mutant copies do.

Only files under ``rtl/`` count. ``dv/coverage/pk_coverage.vlt`` turns line
and branch points off in the testbench, the model and the checkers, which keep
their cover properties. We count as Verilator attaches points:

* A line is a source line with a line or branch point: a statement of an
  always block, a case item or a conditional operator. A continuous assignment
  without a conditional operator carries none.
* A branch is one arm of an if, with or without its else, or of a conditional
  operator.

The target fails when a run's database is missing or unreadable, when a test
target lists no coverage data, when the lines or the branches of the RTL as a
whole are below 90 %, when an exclusion no longer finds its line, and when a
cover point is missed without a reason. A unit below 90 % is flagged in the
report. Every exclusion is a row of ``dv/coverage/exclusions.txt`` with its
reason, and a line is placed by its text, so it follows edits above it.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in
``dv/chk/pk_cover.sv``. Each is bound to the unit that sees its event, so unit
and top-level runs both count. The count is the number of cycles in which the
point held, summed over instances, builds and runs.

.. list-table::
   :header-rows: 1

   * - event
     - cover points
     - condition
   * - sequencer transitions
     - c_idle_agc, c_agc_blind, c_blind_sync, c_sync_train, c_train_data
     - the walk through the states
   * -
     - c_agc_fail to c_data_fail
     - a budget runs out in AGC, BLIND, SYNC, TRAIN or DATA
   * -
     - c_agc_auto to c_data_auto
     - the same with CTRL.AUTO_RESTART, back to IDLE
   * -
     - c_agc_restart to c_fail_restart
     - restart from AGC, BLIND, SYNC, TRAIN, DATA or FAIL
   * - alarm causes
     - c_alarm_adc_strobe, c_alarm_tx_strobe, c_alarm_adc_wdog,
       c_alarm_tx_wdog, c_alarm_seq_timeout, c_alarm_rollback,
       c_alarm_rollback_limit, c_alarm_relock
     - the event that sets each bit of ALARM_CAUSE
   * - saturation classes
     - c_sat_ec, c_sat_lc, c_sat_tr, c_sat_ffe, c_sat_dfe, c_sat_tail,
       c_sat_adapt
     - a saturation counted in CNT_SAT_EC, CNT_SAT_LC and so on
   * - bank events at one boundary
     - c_rmax_rollback, c_rmax_capture, c_rmax_proposal, c_rmax_snapshot,
       c_rollback_commit, c_rollback_capture, c_rollback_proposal,
       c_rollback_snapshot, c_commit_proposal, c_commit_snapshot,
       c_capture_proposal, c_capture_snapshot, c_proposal_snapshot
     - both events of a pair of the event table at one boundary. For a
       rollback and a commit the commit is due and waits, for a rollback and
       a snapshot C is discarded. A commit never meets an rmax change or a
       capture, because each gets PSLVERR while the other is pending.
   * -
     - c_rollback_merge
     - a rollback requested while another is armed
   * - pole on rmax
     - c_pole_rides_rmax
     - in project mode, a projected proposal lands with p1 or p2 on rmax,
       where it already was
   * - biquad roots
     - c_roots_merge, c_roots_split
     - a taken proposal moves a1 and a2 from real to complex roots, and back
   * - impulse at hand-over
     - c_freeze_handover
     - TRAIN passes to DATA while FREEZE holds the updates
   * - slips at full ppm
     - c_slip_full_positive, c_slip_full_negative
     - a slip while the loop integrator (TR_STATUS) is beyond +180 or -180 ppm,
       which sets the sign of the slip
   * - APB during a rollback
     - c_write_in_rollback, c_commit_in_rollback
     - an APB write, and a CMD.COMMIT, while a rollback is pending
   * - first cycle after each reset
     - c_access_after_rst_n, c_adc_after_rst_n
     - an APB access phase and an ADC strobe in the first cycle after rst_n
   * -
     - c_access_after_restart, c_adc_after_restart, c_tx_after_restart,
       c_window_after_restart
     - an APB transfer, an ADC strobe, a transmit strobe and an echo window
       access in the first cycle after CTRL.RESTART clears. The transfer can
       only be in its setup phase there, because the write that clears
       RESTART has its access phase in the last restart cycle.

Coverage results
~~~~~~~~~~~~~~~~

We ran every CI test with coverage on the tree of commit c7a35a4, before the
bank split of the monitor and the register changes of the same day were
merged. The database of tr_cursor_slips on 1_1_1 is missing, because that
run ran into its 600 s time-out under load before the time-out
wrote its database (which it now does), and test_regs ran on the later
register block, so the figures of pk_regs.v mix two versions of that file.
``make coverage`` gave:

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - adapt
     - 522 of 522 (100 %)
     - 161 of 162 (99.4 %)
   * - dfe
     - 273 of 273 (100 %)
     - 107 of 108 (99.1 %)
   * - ec
     - 270 of 270 (100 %)
     - 95 of 96 (99.0 %)
   * - ffe
     - 124 of 124 (100 %)
     - 44 of 44 (100 %)
   * - lc
     - 123 of 123 (100 %)
     - 54 of 54 (100 %)
   * - mon
     - 336 of 336 (100 %)
     - 103 of 106 (97.2 %)
   * - regs
     - 347 of 347 (100 %)
     - 43 of 44 (97.7 %)
   * - seq
     - 315 of 315 (100 %)
     - 90 of 92 (97.8 %)
   * - tr
     - 535 of 535 (100 %)
     - 112 of 112 (100 %)
   * - top (pk_dfe_top, pk_rst_sync)
     - 5 of 5 (100 %)
     - 2 of 2 (100 %)
   * - RTL
     - 2,850 of 2,850 (100 %)
     - 811 of 820 (98.9 %)

The table above is from an earlier tree. ``make coverage`` on the results of
the last clean-clone CI run gave 2,968 of 2,968 lines and 868 of 876
branches (99.1 %) over the RTL, every unit at 97.2 % of branches or more, and
64 of 64 cover points.

All 64 cover points were hit, so no miss needed a reason and no line or
branch is excluded. The branches left open are listed in the known issues.
Two cover points were missed in an earlier run and got a test of their own:
a SYNC budget running out (c_sync_fail) and a DATA budget running out under
auto restart (c_data_auto), both in strobe_budget_states.

Coverage makes the builds and runs slower. A build of the monitor testbench
took 77.2 s of CPU without coverage and 81.4 s with it, the adaptation
testbench 53.5 s and 52.5 s. The top-level build 0_0_1 took 166 s of CPU
without coverage on an idle machine and 193 s with it on a loaded one, so the
15 % there is an upper bound. main_clean took 3.68 s and 4.00 s of CPU, run
side by side. ``make coverage`` itself merges the 76 databases and writes its
report in about 3 s.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs. ``dv/mutants/draw.sh``
draws lines of a unit's RTL with ``shuf`` on a fixed seed, and
``dv/mutants/operator.py`` applies the first matching operator of a fixed list
(control: ``==``, ``!=``, ``&&``, ``||``, ``>=``, an inverted ``if``; data:
``+``, ``-``, ``>>>``, ``<<<``, ``*``). ``make mutants`` applies each row to a
copy of the tree and runs the row's test. A build error or a time-out is
counted as not run, never as a kill.

The draw gave each of the ten units three rows, fifteen in control logic and
fifteen in data paths. The rows of the tail sections (M20 to M22),
adaptation engine (M23 to M25), timing recovery (M26 to M28) and echo
canceller (M29 to M31) were drawn when each unit's own test first passed. One
register row (M09, an ``always @(*)`` sensitivity list) left the table because
it did not build, and the tail rows were drawn again after the sections moved
to a shared multiplier, because their old lines were gone. The later rows
were chosen by hand on logic added after the draw: the PRBS mismatch limit,
polarity swap and zero seed (M32 to M34), the sign-error step of the canceller
(M40, M41), the biquad input shift (M50 to M53) and the hold of b1 (M54).

Results
-------

The last run of ``bash .ci/run`` on a clean clone passed lint and elab on the
five builds, every test target, coverage and the four proofs, and killed all
45 mutants.

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - test_ffe
     - 1301 passed, 0 failed
   * - test_dfe
     - 44058 passed, 0 failed in each biquad build
   * - test_adapt
     - 257758, 258158 and 254758 passed, 0 failed
   * - test_ec
     - 3172946 and 42 passed, 0 failed
   * - test_tr
     - 26 passed, 0 failed
   * - test_lc
     - 487997 passed, 0 failed
   * - test_mon
     - 52 passed, 0 failed
   * - test_regs
     - 25 passed, 0 failed in each of the three builds
   * - test_seq
     - 15339110 passed, 0 failed
   * - channel_test
     - 4921 passed, 0 failed
   * - test_accuracy_short, test_convergence_short, test_convergence_cold_short
     - passed
   * - test_top
     - 74 passed, 0 failed, 4 known failures (see the known issues)
   * - mutants
     - 45 of 45 killed
   * - formal
     - mon_region, mon_atomic, seq_live (prove and cover) passed

The counts are those the testbenches print, so a unit test that checks every
cycle counts far more than one that checks every transaction.

The echo runs with the symbol-error source were run on their own, with the
seeds of ``dv/mk/top.mk``. Every decision, soft value, error and echo
coefficient read matched the model, and the latency was 48 + 16 K cycles on
every decision. ec_err_switch, ec_err_restart, ec_err_cold, ec_converge,
ec_window, ec_tx_faults and ec_reset ran on the current canceller. The other runs were made on the
canceller that formed F_0(i) and F_1(i) in the cycle before the next transmit
symbol, and have not been repeated.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - ec_err_switch, 1_0_1 (``make test``)
     - failed (a known failure); switch at decision 1,055, lock at decision
       8,784, then lock fell 5 times by decision 9,570 with the MSE at 0.251
       to 0.275; coefficient misadjustment -8.4 dB at the switch, -14.0 dB
       after the first lock and -13.9 dB after the gear changes, against
       -15 dB; 9,645 decisions
   * - ec_err_restart, 1_0_1 (``make test_top_long``)
     - failed; first lock at decision 7,984, back 260 and 224 decisions after
       the two restarts under data, lock fell 159 times while watched,
       misadjustment -13.6 to -13.9 dB; 57,200 decisions
   * - ec_err_cold, 1_0_1 (``make test_top_long``)
     - passed; switch at decision 3,071, lock 69,890 decisions after the
       release, no fall of lock over the 500 decisions watched; coefficient
       misadjustment -17.5 dB; MSE 0.015 at the end; 70,498 decisions
   * - ec_err_switch with the drift and the restart that are now in the long
       runs, 1_0_1, earlier canceller
     - lock lost within 200 decisions of the first lock and not regained by
       decision 16,000 (MSE 0.19 to 0.39 in DATA); after a restart under
       PAM-8 data, lock again 1,446 decisions after the release; 18,158
       decisions
   * - ec_err_switch, 1_1_1, loop off at MU0 = 0x9A (h_k = 1) and at 0x66
       (h_k = 0), far end at 0.4 sample (``+EC_TR_CFG`` and
       ``+EC_TR_PHASE``), earlier canceller
     - 14,861 decisions and 25,888 symbol-error updates each; both failed on
       their own lock check, because the fixed bank does not open the eye at
       that sampling phase and the link stays in BLIND or SYNC
   * - ec_converge (1_0_1 and 1_1_1), ec_window, ec_tx_faults, ec_reset
       (1_0_1)
     - passed (1_1_1 on the earlier canceller)

Not run yet
-----------

* Most of the long runs of ``make test_top_long`` (see the known issues). Of
  the timing runs only tr_cold_m200 and tr_cold_p200 on 0_1_1 ran to their
  verdict. The five tr_settle runs, which hold the integrator to 20 ppm from
  decision 30,000 on, have not been run long.
* Accuracy of the timing builds at +200 and -200 ppm against the float64
  timing model.
* ec_err_cold_fast and ec_err_cold_slow (1_1_1), ec_err_drift and the long
  ec_tx_faults with the symbol-error source.
