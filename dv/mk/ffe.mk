# Unit test of the feedforward equalizer.

FFE_BUILD := $(BUILD)/ffe
FFE_SEED := 11
FFE_SRC := rtl/pk_ffe.v dv/chk/pk_ffe_chk.sv dv/unit/ffe/tb_ffe.sv

TEST_TARGETS += test_ffe
COV_RUNS += test_ffe
COV_DATA += $(FFE_BUILD)/coverage.dat

.PHONY: test_ffe

$(FFE_BUILD)/Vtb_ffe: $(FFE_SRC) rtl/include/pk_defs.vh lint/verilator.vlt dv/mk/ffe.mk $(COV_DEPS)
	@mkdir -p $(FFE_BUILD)
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique $(INC) lint/verilator.vlt \
	  --timescale 1ns/1ps --top-module tb_ffe --Mdir $(FFE_BUILD)/obj -o ../Vtb_ffe $(FFE_SRC) $(COV_UNIT) \
	  > $(FFE_BUILD)/build.log 2>&1 || { tail -40 $(FFE_BUILD)/build.log; exit 1; }

test_ffe: $(FFE_BUILD)/Vtb_ffe
	@set -euo pipefail; rm -f $(FFE_BUILD)/coverage.dat; \
	timeout 120 ./$(FFE_BUILD)/Vtb_ffe +verilator+rand+reset+2 +verilator+seed+$(FFE_SEED) \
	  +verilator+error+limit+1000 +verilator+quiet $(call cov_file,$(FFE_BUILD)/coverage.dat) \
	  > $(FFE_BUILD)/test_ffe.log 2>&1 || status=$$?; \
	tail -n 25 $(FFE_BUILD)/test_ffe.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(FFE_BUILD)/test_ffe.log \
	  || { echo "test_ffe: FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_ffe: exit status $$status"; exit 1; }
