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
   * - checkers
     - dv/chk/
     - one bound checker per unit, concurrent assertions on handshakes,
       schedules, saturation counting and bank changes

The latency checker records the strobe cycle of every ADC sample and checks
every decision against 48 + 16 K cycles after the strobe of its cursor
sample, in every top-level test.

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

The twelve adaptation runs (``ADAPT_TESTS`` in ``dv/mk/top.mk``) are part of
``test_top`` but fail until the tail sections and the adaptation engine are
built, because the design then differs from the model at the first symbol that
uses a tail or a proposal. Against the model alone (``make test_model``) the
ten BIQUAD_ENABLE = 1 runs pass. In that mode the blind start on ch04 reaches
lock after about 2,300 decisions. The model also checks its own invariants at
every boundary: the poles of A pass the region test under the rmax in force,
a rejected proposal's rollback lands at the next boundary and a tail
saturation's rollback at the boundary after its symbol.

Not run yet
-----------

* Coverage, formal proofs and the accuracy and convergence targets. They need
  the units that are not built (tails, adaptation, echo canceller, timing
  recovery), and the requirements add them to CI once every unit runs at the
  top level.
* Slips of timing recovery, the one-sided cubic rule and the pole invariants
  of the tail sections, for the same reason.
