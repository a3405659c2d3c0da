# Unit test of the register block, and the check of the C register header against the RTL map.

REGS_BUILD := $(BUILD)/regs
REGS_CONFIGS ?= 0_0_1 0_0_0 1_0_1
REGS_SEED ?= 1
REGS_CC ?= gcc

REGS_SRC := rtl/pk_regs.v rtl/pk_regs_shadow.v rtl/pk_regs_cnt.v dv/tb/pk_tb_coverage.cpp \
	dv/chk/pk_regs_chk.sv dv/unit/regs/tb_pk_regs.sv
REGS_DEPS := $(REGS_SRC) $(wildcard rtl/include/*.vh) dv/mk/regs.mk $(COV_DEPS)
REGS_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-WIDTHEXPAND \
	$(INC) --top-module tb_pk_regs -j $(JOBS)

# Names of pk_defs.vh that the C header repeats
REGS_DEFS_PICK := ^PK_(BK_|BANK_WORDS$$|WORD_W$$|FFE_TAPS$$|DFE_TAPS$$|EC_TAPS$$|SEQ_)

TEST_TARGETS += test_regs
COV_RUNS += test_regs
COV_DATA += $(foreach c,$(REGS_CONFIGS),$(REGS_BUILD)/$(c)/coverage.dat)

.PHONY: test_regs regs_header regs_force

# Pattern rules do not apply to phony targets, so each run depends on a forced target instead.
regs_force:

test_regs: regs_header $(addprefix regs_run_,$(REGS_CONFIGS))
	@echo "test_regs passed: $(REGS_CONFIGS)"

# C HEADER
regs_header: sw/include/pk_dfe_regs.h dv/unit/regs/pk_dfe_regs_check.c dv/unit/regs/regmap_to_c.awk \
	rtl/include/pk_regmap.vh rtl/include/pk_defs.vh
	@set -euo pipefail; mkdir -p $(REGS_BUILD); \
	awk -f dv/unit/regs/regmap_to_c.awk rtl/include/pk_regmap.vh > $(REGS_BUILD)/regmap_check.c; \
	awk -v pick='$(REGS_DEFS_PICK)' -f dv/unit/regs/regmap_to_c.awk rtl/include/pk_defs.vh \
	  > $(REGS_BUILD)/defs_check.c; \
	for f in $(REGS_BUILD)/regmap_check.c $(REGS_BUILD)/defs_check.c dv/unit/regs/pk_dfe_regs_check.c; do \
	  $(REGS_CC) -std=c99 -Wall -Werror -fsyntax-only -I sw/include $$f; \
	done; \
	echo "regs_header: pk_dfe_regs.h matches the RTL map"

# SIMULATION, one build per configuration EC_TR_BQ
.PRECIOUS: $(REGS_BUILD)/%/Vtb_pk_regs

$(REGS_BUILD)/%/Vtb_pk_regs: $(REGS_DEPS)
	@set -euo pipefail; b=$*; ec=$${b%%_*}; rest=$${b#*_}; tr=$${rest%%_*}; bq=$${rest#*_}; \
	mkdir -p $(@D); \
	echo "build regs EC_ENABLE=$$ec TR_ENABLE=$$tr BIQUAD_ENABLE=$$bq"; \
	$(VERILATOR) $(REGS_VFLAGS) -Mdir $(@D) -GEC_ENABLE=$$ec -GTR_ENABLE=$$tr -GBIQUAD_ENABLE=$$bq \
	  $(REGS_SRC) $(COV_UNIT) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

regs_run_%: $(REGS_BUILD)/%/Vtb_pk_regs regs_force
	@set -uo pipefail; log=$(REGS_BUILD)/$*/run.log; rm -f $(REGS_BUILD)/$*/coverage.dat; \
	$< +verilator+rand+reset+2 +seed=$(REGS_SEED) $(call cov_file,$(REGS_BUILD)/$*/coverage.dat) \
	  > $$log 2>&1; rc=$$?; \
	last=$$(tail -n 1 $$log); \
	if [ $$rc -ne 0 ] || ! [[ "$$last" =~ ^[0-9]+\ passed,\ 0\ failed$$ ]]; then \
	  tail -40 $$log; echo "regs $*: FAILED (exit $$rc)"; exit 1; \
	fi; \
	echo "regs $*: $$last"
