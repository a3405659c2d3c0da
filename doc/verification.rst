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
     - dv/model/pk_ref_pkg.sv
     - per-symbol bit-exact model of the shipped builds: strobe supervisor,
       line conditioner, matched delay, FFE, DFE and slicer, sequencer, MSE and
       SNR, lock, bank rules with the exact region test, and the register map
   * - top testbench
     - dv/tb/pk_tb_top.sv, dv/tb/pk_tb_lib.svh
     - clock, reset, scoreboard of every decision, latency checker, cycle
       watchdog, test selection by ``+TEST``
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
sample, in every top-level test.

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
       tail sum, saturation of q, z and e, restarts in traffic
   * - test_lc
     - pk_lc, pk_ec_bypass, pk_tr_bypass
     - AGC gears, freeze, gain writes, BLW timing rule, saturation, cursor
       emission rule, restarts
   * - test_mon
     - pk_mon
     - commits on every edge of the region, captures, snapshots, rollbacks by
       command and MSE, requests meeting at one boundary, rmax changes with
       projection, restart with pending requests, random soak
   * - test_regs
     - pk_regs
     - reset values and access of every register, every PSLVERR case,
       back-to-back accesses, RW1C races, counters, capture copy, both builds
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
model and checks its latency. Tests run in the BIQUAD_ENABLE = 1 build, and
the ones marked in ``dv/mk/top.mk`` also in BIQUAD_ENABLE = 0.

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
   * - strobe_offgrid, strobe_missing, strobe_stop_data, strobe_stop_agc, strobe_budget
     - off-grid and missing strobes, stopped strobes in AGC and in DATA,
       watchdogs, counters, alarm, lock drop and budget expiry
   * - bank_restart
     - commits, captures and cursor writes while restart is held
   * - bank_rollback_cmd, bank_rollback_mse, bank_relock
     - snapshot, rollback by command and by the MSE cause, the hold after a
       rollback and relock
   * - bank_rmax
     - rmax changes that project the active bank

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
   * - ``make convergence``
     - the worst channel at the noise level where the float model reaches
       24 dB, until lock or 150,000 symbols after reset, then on to symbol
       34,000
     - lock (MSE below THR_LOCK_ON in DATA) within 150,000 symbols of reset,
       bit-exact
   * - test_accuracy_short (CI)
     - ch04, 10,000 symbols, SNR over symbols 6,000 to 10,000
     - within 0.5 dB, bit-exact
   * - test_convergence_short (CI)
     - the convergence run with TRAIN_CFG.MIN = 4,096, stopped 3,000 symbols
       after the float model locks
     - lock within that run, bit-exact

``make accuracy`` prints a table of RTL SNR, float SNR, their difference and
the verdict per channel, and names every miss. ``make float_tables`` rewrites
the tables and the start-up file.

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

The start-up is a warm start. Software loads the FFE and DFE words and the AGC
gain of the channel's stored fixed-coefficient case, clears the tail gains and
sets the starting poles below. We do not start from a single cursor tap,
because the two-level decision-directed BLIND state does not open the eye of
the long channels from there. On ch33 the raw two-level decisions are 26 %
wrong, and every step size and freeze threshold we tried ended in a
self-sustaining DFE sequence, usually the all-zero PRBS seed, which SYNC then
accepts.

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

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs. ``dv/mutants/draw.sh``
draws lines of a unit's RTL with ``shuf`` on a fixed seed, and
``dv/mutants/operator.py`` applies the first matching operator of a fixed list
(control: ``==``, ``!=``, ``&&``, ``||``, ``>=``, an inverted ``if``; data:
``+``, ``-``, ``>>>``, ``<<<``, ``*``). ``make mutants`` applies each row to a
copy of the tree and runs the row's test. A build error or a time-out is
counted as not run, never as a kill.

Each unit gets three of the thirty rows. Eighteen rows are drawn for the units
that are built, nine in control logic and nine in data paths. The echo
canceller, timing recovery, tail sections and adaptation engine draw their
twelve rows when their own tests first pass. One register row (M09, an
``always @(*)`` sensitivity list) left the table because it did not build,
and its replacement was drawn by the same script.

Results
-------

The last full run of ``bash .ci/run`` on a clean clone passed lint, elab and
every test target:

.. list-table::
   :header-rows: 1

   * - target
     - result
   * - test_ffe
     - 1301 passed, 0 failed
   * - test_dfe
     - 16703 passed, 0 failed
   * - test_lc
     - 487997 passed, 0 failed
   * - test_mon
     - 36 passed, 0 failed
   * - test_regs
     - 22 passed, 0 failed in each of the two builds
   * - test_seq
     - 15172383 passed, 0 failed
   * - channel_test
     - 4921 passed, 0 failed
   * - test_top
     - 27 passed, 0 failed
   * - mutants
     - 18 of 18 killed

The counts are those the testbenches print, so a unit test that checks every
cycle counts far more than one that checks every transaction.

Not run yet
-----------

* The accuracy and convergence targets are defined but have not passed,
  because the RTL does not adapt yet.
* Coverage and formal proofs. They need
  the units that are not built (tails, adaptation, echo canceller, timing
  recovery), and the requirements add them to CI once every unit runs at the
  top level.
* Slips of timing recovery, the one-sided cubic rule and the pole invariants
  of the tail sections, for the same reason.
