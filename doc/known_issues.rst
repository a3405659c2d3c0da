Known issues
============

Features not built yet
----------------------

* Timing recovery. Builds with TR_ENABLE = 1 stop at elaboration, so slips, the
  one-sided cubic rule and CNT_SLIP are not exercised. TR_CFG is plain storage.
* IIR tail sections. The sections run inside pk_dfe and CNT_SAT_TAIL counts,
  but their rollback request is not wired to pk_mon yet, so the
  tail-saturation rollback cause does not exist at the top level. The
  reference model has no tail sections, so no top-level test enables them.

* Timing recovery at the top level. pk_tr is built with TR_ENABLE = 1 and
  passes its unit test, but the top-level testbench and the reference model
  run only the TR_ENABLE = 0 build, so slips at the top level, the 200 ppm
  coefficient-drift run and the top-level latency check with slips are not run.
* IIR tail sections. The tail sum of the loop add is tied to zero. Tail gains,
  poles and TAIL_CFG are stored, region-tested and applied at boundaries, but
  nothing uses them. CNT_SAT_TAIL never counts and the tail-saturation
  rollback cause does not exist.
* Adaptation engine. P follows A, so adaptation proposals, projection and
  rejection of proposals, CNT_PROJECT, CNT_REJECT and CNT_SAT_ADAPT are not
  exercised. ADAPT_CFG, the gear tables and FREEZE are plain storage.

Targets not measured
--------------------

* Latency is measured (every top-level test checks every decision at
  48 + 16 K cycles). The accuracy target (0.5 dB of the float64 model on 90 %
  of the channel set), the convergence target (150,000 symbols on the worst
  channel) and the recovery target (restore within 4 symbols, lock within
  2,000 symbols after a pole is pushed out) need the adaptation engine and the
  tail sections, and have not been run.
* Coverage (90 % of lines and branches), the SymbiYosys proofs and the place
  and route run (``make pnr``) have not been run. The whole block has about
  92,600 cells after synthesis, above the 40,000 cells that one layout run
  takes, so layout will have to run unit by unit.

Verification gaps
-----------------

* Nine of the thirty mutant rows belong to the units above and are not drawn
  yet.
* The exact cycle of an rmax change, of an automatic restart and of the AGC
  freeze on the sample that enters DATA or FAIL is checked only coarsely by the
  top-level tests.
* Register values without a fixed event cycle (status, counters, causes, MSE,
  SNR) are compared within the 8 cycles the specification allows, not cycle by
  cycle.
* ADAPT_CFG and EC_CFG have no published field layout yet, so only their
  reset value and a write of zero are checked.

* ADAPT_CFG and TR_CFG have no published field layout yet, so only their reset
  value and a write of zero are checked.
* The echo canceller is checked bit for bit by its unit test only. The
  top-level testbench and the reference model cover EC_ENABLE = 0 builds, so
  in the EC_ENABLE = 1 build only a short test of the window, EC_CFG and
  CNT_SAT_EC through the APB slave runs, with no decisions compared.
* The top-level case of a bank degraded inside the snapshot window (design
  review R5) is covered only by the monitor's unit test.
* CI runs longer than the ten minutes it aims at, mostly in the two Verilator
  builds of the top-level testbench.

Design notes for review
-----------------------

* The lock port now comes straight from its register, which is cleared at
  the edge before the first restart cycle and before the cycle in which a
  watchdog is seen expired. The top level forms ``dp_restart_next`` for the
  same purpose in the decision port register of pk_dfe.
* The reset synchronizer has no test-mode bypass, so scan cannot control the
  asynchronous resets.
* Port declarations of pk_mon, pk_regs, pk_seq, the strobe supervisor and the
  top are ANSI with named widths, and include the constants at file scope.
  The other units still use the older style.

* The echo coefficients are S16F15 and move by at least one LSB per update.
  With 96 taps per phase a sign-error update moves the estimate of the current
  sample by up to 96 * 7 LSB, so the residual echo settles at about 0.025 rms
  of full scale in the unit test (25.8 dB below an echo of 0.48 rms). More
  fraction bits in the store, with the datapath using the upper 16, would
  lower that floor at the cost of 192 flops per extra bit.

* The lock port is the lock register ANDed with the restart and watchdog
  state, so that it falls in the first restart cycle. The specification calls
  lock a registered level. The port can glitch inside a cycle when two of its
  inputs change at one edge, and its clock-to-out runs through the restart net.
* dec_strobe and the DFE events are plain flops that look one cycle ahead at
  restart. The top derives that look-ahead from a CTRL write in the access
  phase only, so the one-cycle restart of CTRL.AUTO_RESTART is not foreseen,
  and a decision due in that cycle would reach the port. The register block
  and the sequencer are to provide the exact signal.
* The reset synchronizer has no test-mode bypass, so scan cannot control the
  asynchronous resets.
* pk_regs carries request registers that repeat the monitor's own pending
  flags, and a stored AGC_GAIN value that nothing reads. Both are harmless and
  due for removal.
* Port declarations mix the ANSI style with literal widths and the older style
  with named widths, and a few widths and state codes in pk_mon and the top are
  literals. pk_dfe, its tail sections and the top have ANSI ports with named
  widths, which see the shared constants at compilation-unit scope through
  ``pk_unit.vh``.

* The FFE interpolant buffer is a 64-entry flop array with four read ports
  rather than a RAM behind a wrapper, because it needs four reads per cycle.
* Post-synthesis timing closes with margin at both corners, but wire load,
  clock skew and the ``dp_restart`` fan-out have not been seen, because layout
  has not run.
