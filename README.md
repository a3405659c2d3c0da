# Pukekohe-DFE

Pukekohe-DFE is the receive equalizer of a seabed-node modem: a full-duplex
31.25 Mb/s PAM-8 receiver (10.4167 MBd, two ADC samples per symbol) for
multi-kilometre twisted-pair tethers. Every decision leaves the block at one
fixed latency, because the link also carries time transfer. The RTL is
Verilog-2005 under the module prefix `pk_`, with SystemVerilog checkers bound
from the testbench, for ASAP7 at 333.33 MHz.

```
adc_strobe/sample ─► strobe      ─► echo      ─► line        ─► timing    ─► FFE     ─► DFE and  ─► dec_strobe, dec_symbol,
tx_strobe/symbol     supervisor     canceller    conditioner    recovery     32 taps    slicer       dec_soft, dec_error
                     pk_seq_strobe  pk_ec        pk_lc          pk_tr        pk_ffe     pk_dfe
                                                  ▲  AGC, BLW ◄──── error ─────────────────┤
APB4 ◄─► pk_regs (shadow bank S) ◄─► pk_mon (banks A, P, C, G) ─► coefficients ─► pk_ffe, pk_dfe
                                      pk_seq (start-up, MSE, SNR, lock, alarm) ◄──────────┘
```

## Features in this release

- One clock, strobe-driven schedule with no stalls, and a decision exactly
  48 + 16 K cycles after the ADC strobe of the cursor basepoint (K = CURSOR)
  in every build.
- Strobe supervisor with fixed sample and transmit grids, dropped off-grid
  strobes, zero-filled missing samples and watchdogs on both strobes.
- Echo canceller (`EC_ENABLE = 1`) with 96 shift-and-add taps per T/2 phase,
  the estimate over past transmit symbols precomputed, and sign-error LMS
  that adapts on the raw residual until a programmed point in the start-up
  and then on the symbol error, with a regressor of transmit levels filtered
  by the FFE taps, so that it can converge while the far end talks (shown on
  build 1_0_1, see `doc/known_issues.rst`). Each error
  source has three gears, and a coefficient window lands writes at transmit
  boundaries.
- Line conditioner with digital AGC and decision-directed baseline-wander
  correction.
- Timing recovery (`TR_ENABLE = 1`) with a cubic Farrow interpolator and its
  one-sided form, an NCO whose wrap gives basepoint advances of 0, 1 or 2,
  Mueller-Muller detector and PI loop over +/-400 ppm, slips counted and
  absorbed at constant latency. The loop switches from an acquisition to a
  tracking gear in hardware, and a second detector on the cursor interpolant
  anchors the phase to the line, so every FFE and DFE tap adapts in the
  timing builds. From a cold start the worst lines of the channel set still
  lose the phase (see `doc/known_issues.rst`).
- 32-tap T/2 FFE on four time-shared multipliers, taps addressed by
  interpolant number.
- 16-tap DFE that closes its loop on a PAM-8 level select and one add, two
  first-order IIR tail sections and a biquad (`BIQUAD_ENABLE`) with a
  programmable input shift, each on one shared multiplier.
- Adaptation engine with LMS of the FFE, DFE and tail gains, pole LMS through
  sensitivity recursions with 8 extra pole bits, gears, freeze, and a fixed
  per-symbol schedule on six update lanes.
- Bank manager with active, pending, candidate and last-good banks, the exact
  integer region test of every proposal before it can reach the loop,
  projection or rejection, APB commit and capture at symbol boundaries,
  snapshots and rollback.
- Sequencer from AGC through blind start, PRBS synchronization that tolerates
  a programmed number of failed predictions and either polarity, and training
  to data, with budgets in clock cycles, MSE and SNR estimation, lock with
  hysteresis and masked sticky alarm causes. The block starts cold from a
  three-tap low-pass FFE bank and a reset AGC gain.
- APB4 slave with zero wait states whose read is decoded at the end of the
  setup phase, so PRDATA and PSLVERR come from flops, the register map of the
  specification and a C header in `sw/include/pk_dfe_regs.h`. The decision
  ports, lock and alarm come straight from flops.
- A test_mode input that bypasses the reset synchronizer for scan.

The shipped builds, named EC_ENABLE, TR_ENABLE and BIQUAD_ENABLE, are
`0_0_1`, `0_0_0`, `1_0_1`, `0_1_1` and `1_1_1`. `doc/known_issues.rst` lists
what does not work yet.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, file list `pk_dfe.f`, localparam include files in `rtl/include/` |
| dv/chk/ | bound SystemVerilog checkers, one per unit |
| dv/unit/ | unit testbenches of the FFE, DFE and tail sections, adaptation engine, echo canceller, timing recovery, line conditioner, monitor, registers and sequencer |
| dv/model/ | the bit-exact reference model (SystemVerilog package and its include files) |
| dv/tb/, dv/tests/ | top-level testbench, bus-functional models and tests |
| dv/python/ | channel set generator, float64 models and the accuracy report |
| dv/tests/cases/ | generated channel set, coefficient banks, float64 result tables and link settings |
| dv/mutants/ | mutant draw and run scripts and the mutant table |
| dv/coverage/ | coverage report script, coverage waiver of the testbench and the exclusions with their reasons |
| doc/ | specification, design review, verification notes and known issues |
| syn/ | elaboration check, the ASAP7 flow configuration and SDC, and the report check |
| sw/include/ | register header for software |

## Running

The test command is `make lint elab test mutants coverage` followed by `make
formal`. `.ci/run` installs SciPy with pip and ccache with apt, runs the first
five targets in one make on every core of the machine, the five top-level
builds first, and then the proofs on their own. They need Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys with Yices and Bitwuzla, GNU make,
flock, gcc and Python 3 with NumPy and SciPy. Without ccache the builds run uncached.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, waivers in `lint/verilator.vlt` and inline, each with its reason |
| `make elab` | Yosys reads each shipped build and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests, top-level tests of every build and the short accuracy and convergence runs, fixed seeds, assertions on, random initial state |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make coverage` | merges the coverage databases of every test run and reports line and branch coverage of the RTL per unit and the cover points of the test plan (`COVERAGE=0` builds without coverage) |
| `make formal` | SymbiYosys proofs of the monitor's region, the atomic bank swap and the sequencer's bound, at reduced widths |
| `make accuracy`, `make accuracy_cold`, `make convergence` | the full target runs against the float64 tables from a warm and from a cold start, outside CI |
| `make float_timing`, `make float_echo` | the float64 models of the timing loop and of the echo canceller's update |
| `make test_top_long` | the long echo and timing runs, outside CI |
| `make synth`, `make pnr`, `make pnr_units`, `make pnr_report` | the stock OpenROAD flow on ASAP7, the whole block or one piece (`SYN_TOP`), or every piece in turn, and the verdict of a finished layout (see `doc/physical.rst`) |
| `make gate_x`, `make gate_test` | the synthesized netlist of build 1_1_1 leaving reset from X in Icarus, and one top-level test on it |
| `make synth_sta` | the flow's synthesis and an OpenSTA check of the netlist at both corners, before placement |
| `make cases`, `make float_tables` | regenerate the channel set, coefficient banks and float64 tables |

## Measured results

Each figure below was measured by the make target named, on the state of this
release unless the row says otherwise. A requirement without a figure here was
not measured (see `doc/known_issues.rst`).

| figure | measured | requirement | target |
|---|---|---|---|
| latency, every decision of every top-level run | 48 + 16 K cycles after the cursor basepoint in all five builds, including runs with slips | at most 48 + 16 K, one constant | `make test` (test_top) |
| decisions, soft values and errors against the reference model | every decision of every top-level run bit-exact; tr_cursor0_slips (0_1_1, 1_1_1) fails its own lock check, tr_cursor_slips (1_1_1) its lock watch at +200 ppm and ec_err_switch (1_0_1) its lock watch and misadjustment limit, all listed in `doc/known_issues.rst` | bit-exact | `make test` (test_top) |
| accuracy, short run on ch04 | 31.05 dB against 30.96 dB for the float64 model, bit-exact | within 0.5 dB on 36 of 40 channels | `make test` (test_accuracy_short) |
| accuracy over the 40-channel set, warm start | 40 of 40 channels within 0.5 dB (largest difference 0.12 dB, ch08), every run bit-exact, measured before the cold start-up changed | within 0.5 dB on 36 of 40 channels | `make accuracy` |
| accuracy over the 40-channel set, cold start | ch00 to ch03 run, each within 0.05 dB of the float64 cold start, bit-exact; 36 channels not run | within 0.5 dB on 36 of 40 channels | `make accuracy_cold` |
| convergence on ch33 from the cold start, at the noise where the float64 model reaches 24 dB | lock at symbol 75,694 (75,702 after reset), float64 model 75,714; one lock drop, after symbol 100,361; 22.45 dB over symbols 190,000 to 200,000 (float64 22.54 dB); bit-exact | lock within 150,000 symbols of reset, no drop to 200,000 | `make convergence` |
| short cold start on ch04 | lock at symbol 6,808 (float64 6,731), no lock drop, bit-exact | lock, no drop | `make test` (test_convergence_cold_short) |
| echo canceller cold start with the far end talking from the first symbol, ch27, echo 9 dB above the far end, build 1_0_1 | switch at decision 3,071, lock 69,890 decisions after release, no fall of lock over the 500 decisions watched after it, coefficient misadjustment -17.5 dB, bit-exact over 70,498 decisions | lock within 150,000 symbols, and a lock that holds | `make test_top_long` (ec_err_cold) |
| echo canceller switch and lock on fixed banks, build 1_0_1 | switch at decision 1,055, lock at 8,784, bit-exact over 9,645 decisions; lock does not hold (it falls 5 times by decision 9,570, MSE 0.251 to 0.275 against THR_LOCK_OFF 0.250) and the coefficient misadjustment stays at -13.9 to -14.0 dB against the -15 dB limit, a known failure | a lock that holds | `make test` (ec_err_switch) |
| echo canceller slicer misadjustment, float64 model, ch33, ch17 and ch27, far end talking from the first symbol | below -30 dB by symbol 9,000 at every interpolator fraction from 0 to 0.95 and at +/-200 ppm; -42.9 to -53.0 dB at symbol 30,000 | about -30 dB for the hand-over | `make float_echo` |
| timing cold start of build 0_1_1 on ch04 at +/-200 ppm, every group adapting | lock at decision 68,110 for both signs, no lock drop over the next 40,000 decisions, bit-exact | lock within 150,000 symbols | `make test_top_long` (tr_cold_m200, tr_cold_p200) |
| timing acquisition from +/-200 ppm, warm start | lock at decision 404 (0_1_1) and 409 (1_1_1) at -200 ppm, 1,202 and 1,328 at +200 ppm, bit-exact | | `make test` (tr_acquire_slow, tr_acquire_fast) |
| slips at full ppm with every group adapting | 5 slips at -200 ppm (0_1_1) and 6 at +200 ppm (1_1_1), no lock drop | no lock drop, constant latency | `make test` (tr_slip_tails_m200, tr_slip_tails_p200) |
| FFE centroid at +200 ppm, every group adapting | 9.094 to 9.156 taps against 9.156 at the end of TRAIN over 50,754 decisions (the run was shortened) | within 0.5 tap | `make test_top_long` (tr_drift) |
| timing cold start on the worst lines, float64 model | ch17, ch22 and ch33 lose the phase at 0 and -200 ppm; ch04 settles within 20 ppm at all three offsets | lock from a cold start on the worst channel | `make float_timing` |
| line and branch coverage of the RTL over the CI runs | lines 2,973 of 2,973, branches 868 of 876 (99.1 %), every unit above 90 % of branches, 64 of 64 cover points, nothing excluded | 90 % of lines and of branches | `make coverage` |
| CI run (`bash .ci/run`) on a clean clone on this 8-core machine | 45 minutes wall-clock with an empty compiler cache; top-level runs 74 passed, 4 known failures; coverage passed; 45 of 45 mutants killed; the four proofs passed | aims at 30 minutes | `.ci/run` |
| formal proofs | region of A, C and G at 6-bit poles (k-induction, k = 16), atomic bank swap (k = 4) and the sequencer's bound (k = 4) at full width, all proven | proofs at reduced widths | `make formal` |
| mutants | 45 of 45 killed, none waived; rows M55 to M59 drawn for the lines changed since the last draw | 30 drawn, at most 2 waived | `make mutants` |
| size after synthesis, build 1_1_1, main before the registered APB read, the timing anchor and the symbol-error canceller | 272,200 cells, 27,227 flops | | `make synth_sta` |
| slack before placement, same netlist, no wires | setup 361.0 ps at WC and 789.4 ps at BC; hold 30.3 and 23.7 ps before repair | no negative slack | `make synth_sta` |
| routed pieces, build 1_1_1 | pk_seq_strobe, pk_mon_recip and pk_lc from 5b74229: every net routed, no DRC violation, positive setup and hold at WC and BC (smallest hold 11.2 ps, pk_lc at BC), recovery and removal not timed in a piece; pk_mon_region from 5b74229 fails hold after clock tree synthesis (worst -137.6 ps, -15.1 ps when the hold repair stops); pk_dfe from bf9503f not finished (stopped in the detailed route); the other pieces not run | every net routed, no DRC, no negative slack | `make pnr_units`, `make pnr_report`, `make pnr` |
| netlist from X in Icarus | every control output known through reset, BUILD read correct, on the netlist before the test-mode pin | | `make gate_x` |

## Documents

- `doc/interface.rst`: the specification of ports, timing, formats, banks,
  adaptation, echo canceller, timing recovery, sequencer and registers.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: testbench, tests, accuracy runs, coverage and mutants.
- `doc/physical.rst`: synthesis and layout flow, constraints and results.
- `doc/known_issues.rst`: open issues, missing features and missed targets.
