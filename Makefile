# Pukekohe-DFE build, lint, elaboration and tests.

SHELL := /bin/bash
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD ?= build
JOBS ?= 2

RTL_F ?= rtl/pk_dfe.f
INC := +incdir+rtl/include

# Compiler cache for the C++ of every Verilator build, shared with the mutant copies. The
# Verilator runtime and unchanged generated files are then compiled once per tree.
ifneq ($(shell command -v ccache),)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_SLOPPINESS ?= pch_defines,time_macros
OBJCACHE ?= ccache
export CCACHE_DIR CCACHE_SLOPPINESS OBJCACHE
endif

# COVERAGE
# Every simulation build of the RTL is instrumented, and every run writes its own database next
# to its log. COVERAGE=0 builds without it, as the mutant copies do.
COVERAGE ?= 1
COV_VLT := dv/coverage/pk_coverage.vlt
COV_SRC := dv/chk/pk_cover.sv
COV_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(COV_VLT))
COV_UNIT := $(if $(filter 1,$(COVERAGE)),$(COV_VFLAGS) $(COV_SRC))
COV_DEPS := $(COV_VLT) $(COV_SRC)
cov_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1))

# Shipped builds: EC_ENABLE, TR_ENABLE, BIQUAD_ENABLE
BUILDS := 0_0_1 0_0_0 1_0_1 0_1_1 1_1_1

.PHONY: all lint elab test clean

all: lint elab test

include $(wildcard dv/mk/*.mk)
include syn/synth.mk

# The runs of every test target, listed by the files above
coverage: $(COV_RUNS)

# LINT
lint: $(addprefix lint_,$(BUILDS))

lint_%:
	@set -euo pipefail; b=$*; ec=$${b%%_*}; rest=$${b#*_}; tr=$${rest%%_*}; bq=$${rest#*_}; \
	echo "lint EC_ENABLE=$$ec TR_ENABLE=$$tr BIQUAD_ENABLE=$$bq"; \
	$(VERILATOR) --lint-only -Wall $(INC) lint/verilator.vlt -f $(RTL_F) --top-module pk_dfe_top \
	  -GEC_ENABLE=$$ec -GTR_ENABLE=$$tr -GBIQUAD_ENABLE=$$bq; \
	$(SLANG) -q --top pk_dfe_top -I rtl/include -f $(RTL_F) \
	  -G EC_ENABLE=$$ec -G TR_ENABLE=$$tr -G BIQUAD_ENABLE=$$bq

# ELABORATION
elab: $(addprefix elab_,$(BUILDS))

elab_%:
	@set -euo pipefail; b=$*; ec=$${b%%_*}; rest=$${b#*_}; tr=$${rest%%_*}; bq=$${rest#*_}; \
	mkdir -p $(BUILD)/elab; log=$(BUILD)/elab/elab_$$b.log; \
	echo "elab EC_ENABLE=$$ec TR_ENABLE=$$tr BIQUAD_ENABLE=$$bq"; \
	EC=$$ec TR=$$tr BQ=$$bq RTL_F=$(RTL_F) $(YOSYS) -q -l $$log -c syn/elab.tcl > /dev/null || { tail -30 $$log; exit 1; }; \
	grep -q "ELAB CLEAN" $$log || { echo "elab: no verdict in $$log"; exit 1; }

# TESTS
test: $(TEST_TARGETS)
	@echo "all test targets passed: $(TEST_TARGETS)"

clean:
	rm -rf $(BUILD)

# MUTANTS
# Every row is its own target, so the copies fill the jobs that the other builds leave free.
# They run at a lower priority to keep the top-level builds and runs ahead of them.
MUTANT_DIR := $(BUILD)/mutants
MUTANT_IDS := $(shell awk -F'\t' 'NF >= 8 && $$1 != "id" && $$1 !~ /^\#/ {print $$1}' \
	dv/mutants/mutants.tsv)

.PHONY: mutants mutant_force
mutant_force:

$(MUTANT_DIR)/%.res: mutant_force
	@BUILD=$(BUILD) nice -n 5 dv/mutants/run.sh --one $* $@

mutants: $(patsubst %,$(MUTANT_DIR)/%.res,$(MUTANT_IDS))
	@dv/mutants/run.sh --summary $^
