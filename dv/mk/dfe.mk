# Unit test of the DFE loop and slicer.

DFE_BUILD := $(BUILD)/dfe
DFE_SEED := 11
DFE_SRC := rtl/pk_dfe.v dv/chk/pk_dfe_chk.sv dv/unit/dfe/tb_pk_dfe.sv dv/unit/dfe/tb_pk_dfe_exit.cpp

TEST_TARGETS += test_dfe

.PHONY: test_dfe

$(DFE_BUILD)/Vtb_pk_dfe: $(DFE_SRC) rtl/include/pk_defs.vh dv/mk/dfe.mk
	@mkdir -p $(DFE_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique $(INC) \
	  --timescale 1ns/1ps --top-module tb_pk_dfe --Mdir $(DFE_BUILD)/obj -o ../Vtb_pk_dfe $(DFE_SRC) \
	  > $(DFE_BUILD)/build.log 2>&1 || { tail -40 $(DFE_BUILD)/build.log; exit 1; }

test_dfe: $(DFE_BUILD)/Vtb_pk_dfe
	@set -euo pipefail; \
	timeout 120 $(DFE_BUILD)/Vtb_pk_dfe +verilator+rand+reset+2 +verilator+seed+$(DFE_SEED) \
	  +verilator+error+limit+1000 > $(DFE_BUILD)/test_dfe.log 2>&1 || status=$$?; \
	tail -n 25 $(DFE_BUILD)/test_dfe.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(DFE_BUILD)/test_dfe.log \
	  || { echo "test_dfe: FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_dfe: exit status $$status"; exit 1; }
