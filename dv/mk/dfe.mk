# Unit test of the DFE loop, tail sections and slicer, with and without the biquad.

DFE_BUILD := $(BUILD)/dfe
DFE_SEED := 11
DFE_RTL := rtl/pk_dfe_tail_out.v rtl/pk_dfe_tail.v rtl/pk_dfe_biquad.v rtl/pk_dfe.v
DFE_SRC := $(DFE_RTL) dv/chk/pk_dfe_chk.sv dv/unit/dfe/tb_pk_dfe.sv dv/unit/dfe/tb_pk_dfe_exit.cpp
DFE_DEPS := $(DFE_SRC) rtl/include/pk_defs.vh rtl/include/pk_regmap.vh rtl/include/pk_unit.vh \
  dv/mk/dfe.mk $(COV_DEPS)

TEST_TARGETS += test_dfe
COV_RUNS += test_dfe
COV_DATA += $(DFE_BUILD)/bq1/coverage.dat $(DFE_BUILD)/bq0/coverage.dat

.PHONY: test_dfe test_dfe_bq1 test_dfe_bq0

# $(1): biquad build, 1 or 0
define dfe_verilate
	@mkdir -p $(DFE_BUILD)/bq$(1)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -j $(JOBS) --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique $(INC) -GBIQUAD=$(1) \
	  --timescale 1ns/1ps --top-module tb_pk_dfe --Mdir $(DFE_BUILD)/bq$(1)/obj -o ../Vtb_pk_dfe \
	  $(DFE_SRC) $(COV_UNIT) > $(DFE_BUILD)/bq$(1)/build.log 2>&1 || { tail -40 $(DFE_BUILD)/bq$(1)/build.log; exit 1; }
endef

define dfe_run
	@set -euo pipefail; rm -f $(DFE_BUILD)/bq$(1)/coverage.dat; \
	timeout 300 $(DFE_BUILD)/bq$(1)/Vtb_pk_dfe +verilator+rand+reset+2 +verilator+seed+$(DFE_SEED) \
	  +verilator+error+limit+1000 $(call cov_file,$(DFE_BUILD)/bq$(1)/coverage.dat) \
	  > $(DFE_BUILD)/bq$(1)/test_dfe.log 2>&1 || status=$$?; \
	echo "test_dfe BIQUAD_ENABLE=$(1)"; \
	tail -n 25 $(DFE_BUILD)/bq$(1)/test_dfe.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(DFE_BUILD)/bq$(1)/test_dfe.log \
	  || { echo "test_dfe BIQUAD_ENABLE=$(1): FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_dfe BIQUAD_ENABLE=$(1): exit status $$status"; exit 1; }
endef

$(DFE_BUILD)/bq1/Vtb_pk_dfe: $(DFE_DEPS)
	$(call dfe_verilate,1)

$(DFE_BUILD)/bq0/Vtb_pk_dfe: $(DFE_DEPS)
	$(call dfe_verilate,0)

test_dfe_bq1: $(DFE_BUILD)/bq1/Vtb_pk_dfe
	$(call dfe_run,1)

test_dfe_bq0: $(DFE_BUILD)/bq0/Vtb_pk_dfe
	$(call dfe_run,0)

# One build at a time, so the two never use more than two jobs together
test_dfe:
	@$(MAKE) --no-print-directory test_dfe_bq1
	@$(MAKE) --no-print-directory test_dfe_bq0
