# Unit test of timing recovery.

TR_BUILD := $(BUILD)/tr
TR_SEED := 5
TR_SRC := rtl/pk_tr_loop.v rtl/pk_tr_farrow.v rtl/pk_tr.v dv/chk/pk_tr_chk.sv dv/unit/tr/tb_pk_tr.sv

TEST_TARGETS += test_tr
COV_RUNS += test_tr
COV_DATA += $(TR_BUILD)/coverage.dat

.PHONY: test_tr

$(TR_BUILD)/Vtb_pk_tr: $(TR_SRC) rtl/include/pk_defs.vh rtl/include/pk_regmap.vh dv/mk/tr.mk $(COV_DEPS)
	@mkdir -p $(TR_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique $(INC) \
	  --timescale 1ns/1ps --top-module tb_pk_tr --Mdir $(TR_BUILD)/obj -o ../Vtb_pk_tr $(TR_SRC) $(COV_UNIT) \
	  > $(TR_BUILD)/build.log 2>&1 || { tail -40 $(TR_BUILD)/build.log; exit 1; }

test_tr: $(TR_BUILD)/Vtb_pk_tr
	@set -euo pipefail; rm -f $(TR_BUILD)/coverage.dat; \
	timeout 600 $(TR_BUILD)/Vtb_pk_tr +verilator+rand+reset+2 +verilator+seed+$(TR_SEED) \
	  +verilator+error+limit+1000 $(call cov_file,$(TR_BUILD)/coverage.dat) > $(TR_BUILD)/test_tr.log 2>&1 || status=$$?; \
	tail -n 30 $(TR_BUILD)/test_tr.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(TR_BUILD)/test_tr.log \
	  || { echo "test_tr: FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_tr: exit status $$status"; exit 1; }

# Float64 timing loop from a cold start, outside CI (about 30 minutes). Each line runs at the
# input SNR of its 24 dB point.
PYTHON ?= python3
FLOAT_TIMING := $(PYTHON) dv/python/pk_float_timing.py

.PHONY: float_timing

float_timing:
	@mkdir -p $(TR_BUILD)/float; out=$(TR_BUILD)/float; \
	$(FLOAT_TIMING) --symbols 100000 --table ch04:26 ch17:33 ch22:33 ch33:33 \
	  > $$out/acquire.txt; \
	$(FLOAT_TIMING) --long --symbols 300000 --set noise_db=26.0 > $$out/long.txt & \
	$(FLOAT_TIMING) --fixed-phase --symbols 24000 --set noise_db=26.0 > $$out/fixed_phase.txt & \
	wait; \
	for s in 0 2 6; do $(FLOAT_TIMING) --long --symbols 150000 --set noise_db=26.0 \
	  anchor_shift=$$s > $$out/long_shift$$s.txt & done; wait; \
	head -20 $$out/*.txt
