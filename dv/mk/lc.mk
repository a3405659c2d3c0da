# Unit test of the front end: echo bypass, line conditioner and matched delay.

LC_BUILD := $(BUILD)/lc
LC_SEED := 7
LC_SRC := rtl/pk_ec_bypass.v rtl/pk_lc.v rtl/pk_tr_bypass.v \
  dv/chk/pk_lc_chk.sv dv/chk/pk_tr_bypass_chk.sv \
  dv/unit/lc/tb_lc.sv dv/unit/lc/tb_lc_exit.cpp

TEST_TARGETS += test_lc
COV_RUNS += test_lc
COV_DATA += $(LC_BUILD)/coverage.dat

.PHONY: test_lc

$(LC_BUILD)/Vtb_lc: $(LC_SRC) rtl/include/pk_defs.vh rtl/include/pk_regmap.vh dv/mk/lc.mk $(COV_DEPS)
	@mkdir -p $(LC_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique $(INC) \
	  --timescale 1ns/1ps --top-module tb_lc --Mdir $(LC_BUILD)/obj -o ../Vtb_lc $(LC_SRC) $(COV_UNIT) \
	  > $(LC_BUILD)/build.log 2>&1 \
	  || { tail -40 $(LC_BUILD)/build.log; exit 1; }

test_lc: $(LC_BUILD)/Vtb_lc
	@set -euo pipefail; rm -f $(LC_BUILD)/coverage.dat; \
	timeout 120 ./$(LC_BUILD)/Vtb_lc +verilator+rand+reset+2 +verilator+seed+$(LC_SEED) \
	  +verilator+error+limit+1000 +verilator+quiet $(call cov_file,$(LC_BUILD)/coverage.dat) \
	  > $(LC_BUILD)/test_lc.log 2>&1 || status=$$?; \
	grep -v '^cover ' $(LC_BUILD)/test_lc.log | tail -n 25; \
	tail -n 1 $(LC_BUILD)/test_lc.log | grep -Eq '^[0-9]+ passed, 0 failed$$' \
	  || { echo "test_lc: FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_lc: exit status $$status"; exit 1; }
