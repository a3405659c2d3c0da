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
