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
  48 + 16 K cycles after the ADC strobe of the cursor sample (K = CURSOR).
- Strobe supervisor with a fixed sample grid, dropped off-grid strobes,
  zero-filled missing samples and watchdogs on both strobes.
- Line conditioner with digital AGC (power detector, gain integrator with two
  gears, freeze and tracking) and decision-directed baseline-wander correction
  with a programmable leak.
- 32-tap T/2 FFE on four time-shared multipliers, taps addressed by
  interpolant number, with only tap 0 and the final sum after the newest sample.
- 16-tap DFE that closes its loop on a PAM-8 level select and one add, with two
  first-order IIR tail sections and an optional biquad, slicer, soft value and
  error.
- Bank manager with active, pending, candidate and last-good banks, exact
  integer region test, APB commit and capture at symbol boundaries, snapshots
  and rollback.
- Sequencer from AGC through blind start, PRBS synchronization and training to
  data, with budgets in clock cycles, MSE and SNR estimation, lock with
  hysteresis and masked sticky alarm causes.
- APB4 slave with zero wait states, the register map of the specification and
  a C header in `sw/include/pk_dfe_regs.h`.

Shipped builds are `EC_ENABLE = 0`, `TR_ENABLE = 0`, with `BIQUAD_ENABLE` 0
or 1. The echo canceller, timing recovery and the adaptation engine are
specified but not built, and builds that ask for them stop at elaboration. The known issues list the rest.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, file list `pk_dfe.f`, localparam include files in `rtl/include/` |
| dv/chk/ | bound SystemVerilog checkers, one per unit |
| dv/unit/ | unit testbenches of the FFE, DFE, line conditioner, monitor, registers and sequencer |
| dv/model/ | the bit-exact reference model (SystemVerilog package) |
| dv/tb/, dv/tests/ | top-level testbench, bus-functional models and tests |
| dv/python/ | channel set generator and float64 model |
| dv/tests/cases/ | generated channel set and coefficient banks |
| dv/mutants/ | mutant draw and run scripts and the mutant table |
| doc/ | specification, design review, verification notes and known issues |
| syn/ | elaboration checks and the ASAP7 flow configuration |
| sw/include/ | register header for software |

## Running

The test command is `make lint elab test mutants`. `.ci/run` installs SciPy
with pip and runs these targets in that order, the tests two at a time. They
need Verilator 5.052, slang, Yosys with read_slang, GNU make, gcc and Python 3
with NumPy and SciPy.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, waivers in `lint/verilator.vlt` and inline, each with its reason |
| `make elab` | Yosys reads each shipped build and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests and top-level tests, fixed seeds, assertions on, random initial state |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make cases` | regenerates the channel set and coefficient banks |

## Measured results

Each figure below was measured on the shipped builds by the make target
named. Where a requirement has no figure here, it has not been measured yet
(see `doc/known_issues.rst`).

| figure | measured | requirement | target |
|---|---|---|---|
| latency, every decision of every top-level test | 48 + 16 K cycles after the cursor strobe | at most 48 + 16 K | `make test` (test_top) |
| decisions, soft values and errors against the reference model | bit-exact in 27 of 27 top-level runs | bit-exact | `make test` (test_top) |
| unit tests | FFE 1301, DFE 16703, line conditioner 487997, monitor 36, registers 22 per build, sequencer 15172383 checks, 0 failed | | `make test` |
| mutants | 18 of 18 killed | 30 drawn, at most 2 waived | `make mutants` |
| setup slack after synthesis, 3.0 ns clock | +451.6 ps slow corner, +855.3 ps fast corner | no negative slack | `make synth` |
| hold slack after synthesis | +30.3 ps slow corner, +21.4 ps fast corner | no negative slack | `make synth` |
| size after synthesis | 92,574 cells, 12,424 flops | | `make synth` |
| CI run (`bash .ci/run`) on this 8-core machine while other work ran | about 16 minutes | aims at 10 | `.ci/run` |

Accuracy against the float64 model, convergence within 150,000 symbols and
recovery after a pole is pushed out need the adaptation engine and the tail
sections, and are not measured.

## Documents

- `doc/interface.rst`: the specification of ports, timing, formats, banks,
  sequencer and registers.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: testbench, tests and mutants.
- `doc/known_issues.rst`: open issues, missing features and missed targets.
