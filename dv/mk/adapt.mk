# Unit test of the adaptation engine with the FFE read port, in both shipped parameter sets
# and with timing recovery built in.

ADAPT_BUILD := $(BUILD)/adapt
ADAPT_SEED := 11
ADAPT_RTL := rtl/pk_ffe.v rtl/pk_adapt_mul.v rtl/pk_adapt_lane.v rtl/pk_adapt_sens.v rtl/pk_adapt.v
ADAPT_SRC := $(ADAPT_RTL) dv/chk/pk_adapt_chk.sv dv/unit/adapt/tb_pk_adapt.sv \
  dv/unit/adapt/tb_pk_adapt_exit.cpp
# TR_ENABLE_BIQUAD_ENABLE
ADAPT_CONFIGS := 0_1 0_0 1_1

TEST_TARGETS += test_adapt
COV_RUNS += test_adapt
COV_DATA += $(foreach c,$(ADAPT_CONFIGS),$(ADAPT_BUILD)/$(c)/coverage.dat)

.PHONY: test_adapt

$(ADAPT_BUILD)/%/Vtb_pk_adapt: $(ADAPT_SRC) rtl/include/pk_defs.vh rtl/include/pk_regmap.vh dv/mk/adapt.mk \
  $(COV_DEPS)
	@mkdir -p $(ADAPT_BUILD)/$*
	@c=$*; tr=$${c%%_*}; bq=$${c#*_}; \
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
	  --x-assign unique --x-initial unique $(INC) -GTR_ENABLE=$$tr -GBIQUAD_ENABLE=$$bq \
	  --timescale 1ns/1ps --top-module tb_pk_adapt --Mdir $(ADAPT_BUILD)/$*/obj -o ../Vtb_pk_adapt \
	  $(ADAPT_SRC) $(COV_UNIT) > $(ADAPT_BUILD)/$*/build.log 2>&1 || { tail -40 $(ADAPT_BUILD)/$*/build.log; exit 1; }

test_adapt: $(addsuffix /Vtb_pk_adapt,$(addprefix $(ADAPT_BUILD)/,$(ADAPT_CONFIGS)))
	@set -euo pipefail; \
	for c in $(ADAPT_CONFIGS); do \
	  log=$(ADAPT_BUILD)/$$c/test_adapt.log; status=0; rm -f $(ADAPT_BUILD)/$$c/coverage.dat; \
	  echo "test_adapt TR_ENABLE_BIQUAD_ENABLE=$$c"; \
	  timeout 300 $(ADAPT_BUILD)/$$c/Vtb_pk_adapt +verilator+rand+reset+2 +verilator+seed+$(ADAPT_SEED) \
	    +verilator+error+limit+1000 $(call cov_file,$(ADAPT_BUILD)/$$c/coverage.dat) > $$log 2>&1 \
	    || status=$$?; \
	  tail -n 12 $$log; \
	  grep -Eq '^[0-9]+ passed, 0 failed$$' $$log || { echo "test_adapt $$c: FAILED"; exit 1; }; \
	  [ "$$status" -eq 0 ] || { echo "test_adapt $$c: exit status $$status"; exit 1; }; \
	done
