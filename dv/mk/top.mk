# Top-level tests against the reference model.

TOP_BUILD := build/top
TOP_RTL_ARGS = $(if $(wildcard rtl/pk_dfe.f),-f rtl/pk_dfe.f,$(wildcard rtl/*.v))
TOP_RTL_DEPS = $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh)
TOP_CHK := $(wildcard dv/chk/*.sv)
TOP_TB := dv/model/pk_ref_pkg.sv dv/tb/pk_apb_bfm.sv dv/tb/pk_tx_bfm.sv dv/tb/pk_channel_bfm.sv \
	dv/tb/pk_tb_top.sv
TOP_TB_DEPS := $(TOP_TB) dv/tb/pk_tb_lib.svh $(wildcard dv/model/*.svh dv/tests/*.sv) dv/mk/top.mk
TOP_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -j 2 \
	+incdir+rtl/include +incdir+dv/model +incdir+dv/tb +incdir+dv/tests \
	--x-assign unique --x-initial unique --top-module pk_tb_top
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7 +verilator+error+limit+1000

# test name, build (biquad 1 or 0), seed
TOP_TESTS := \
	main_clean:1:11 main_noise:1:12 main_impulse:1:13 main_agc:1:14 main_saturate:1:16 \
	cursor_masks:1:21 \
	apb_regs:1:31 apb_errors:1:32 apb_commit:1:33 apb_capture:1:34 \
	reset_hard:1:41 reset_soft:1:42 \
	strobe_offgrid:1:51 strobe_missing:1:52 strobe_stop_data:1:53 strobe_stop_agc:1:54 \
	strobe_budget:1:55 \
	bank_restart:1:61 bank_rollback_cmd:1:62 bank_rollback_mse:1:63 bank_relock:1:64 \
	bank_rmax:1:65 \
	main_clean:0:15 cursor_masks:0:22 apb_regs:0:35 apb_errors:0:36 bank_rmax:0:66 \
	$(ADAPT_TESTS)

# Tail sections, adaptation and proposals
ADAPT_TESTS := \
	adapt_startup:1:71 tails_fixed:1:72 tails_fixed:0:73 adapt_recovery:1:74 adapt_project:1:75 \
	adapt_biquad_merge:1:76 adapt_impulse_handover:1:77 adapt_commit_rollback:1:78 \
	tail_sat_limit:1:79 adapt_freeze:1:80 adapt_gears:1:81 adapt_startup:0:82

BQ ?= 1
TEST ?= main_clean
SEED ?= 1
TOP_ARGS ?=

.PHONY: test_top test_top_one top_build

TEST_TARGETS += test_top

# The two builds run one after the other, so the build never uses more than two jobs
define top_verilate
	@mkdir -p $(TOP_BUILD)/bq$(1)
	verilator $(TOP_VFLAGS) +define+PK_BIQUAD_ENABLE=$(1) -Mdir $(TOP_BUILD)/bq$(1) -o Vpk_tb_top \
	  $(TOP_TB) $(TOP_RTL_ARGS) $(TOP_CHK) > $(TOP_BUILD)/bq$(1).build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/bq$(1).build.log; exit 1; }
endef

$(TOP_BUILD)/bq1/Vpk_tb_top: $(TOP_RTL_DEPS) $(TOP_TB_DEPS) $(TOP_CHK)
	$(call top_verilate,1)

$(TOP_BUILD)/bq0/Vpk_tb_top: $(TOP_RTL_DEPS) $(TOP_TB_DEPS) $(TOP_CHK) | $(TOP_BUILD)/bq1/Vpk_tb_top
	$(call top_verilate,0)

top_build: $(TOP_BUILD)/bq1/Vpk_tb_top $(TOP_BUILD)/bq0/Vpk_tb_top

test_top: top_build
	@mkdir -p $(TOP_BUILD)/logs; pass=0; failed=0; \
	for t in $(TOP_TESTS); do \
	  name=$${t%%:*}; rest=$${t#*:}; bq=$${rest%%:*}; seed=$${rest#*:}; \
	  log=$(TOP_BUILD)/logs/$$name.bq$$bq.log; \
	  if timeout 600 $(TOP_BUILD)/bq$$bq/Vpk_tb_top +TEST=$$name +SEED=$$seed $(TOP_RUN_FLAGS) \
	       $(TOP_ARGS) > $$log 2>&1 && grep -q "^PASS $$name" $$log; then \
	    echo "PASS $$name.bq$$bq"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL $$name.bq$$bq (see $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$failed failed"; \
	test $$failed -eq 0

test_top_one: $(TOP_BUILD)/bq$(BQ)/Vpk_tb_top
	@mkdir -p $(TOP_BUILD)/logs; log=$(TOP_BUILD)/logs/$(TEST).bq$(BQ).log; \
	if $(TOP_BUILD)/bq$(BQ)/Vpk_tb_top +TEST=$(TEST) +SEED=$(SEED) $(TOP_RUN_FLAGS) $(TOP_ARGS) \
	     > $$log 2>&1 && grep -q "^PASS $(TEST)" $$log; then \
	  tail -3 $$log; echo "1 passed, 0 failed"; \
	else \
	  tail -40 $$log; echo "0 passed, 1 failed"; exit 1; \
	fi

# The same tests against the model alone, which drives the ports in place of the design
MODEL_BUILD := build/model

define model_verilate
	@mkdir -p $(MODEL_BUILD)/bq$(1)
	verilator $(TOP_VFLAGS) +define+PK_MODEL_ONLY +define+PK_BIQUAD_ENABLE=$(1) \
	  -Mdir $(MODEL_BUILD)/bq$(1) -o Vpk_tb_top $(TOP_TB) > $(MODEL_BUILD)/bq$(1).build.log 2>&1 \
	  || { tail -40 $(MODEL_BUILD)/bq$(1).build.log; exit 1; }
endef

$(MODEL_BUILD)/bq1/Vpk_tb_top: $(TOP_TB_DEPS)
	$(call model_verilate,1)

$(MODEL_BUILD)/bq0/Vpk_tb_top: $(TOP_TB_DEPS) | $(MODEL_BUILD)/bq1/Vpk_tb_top
	$(call model_verilate,0)

.PHONY: test_model test_model_one model_build

model_build: $(MODEL_BUILD)/bq1/Vpk_tb_top $(MODEL_BUILD)/bq0/Vpk_tb_top

test_model: model_build
	@mkdir -p $(MODEL_BUILD)/logs; pass=0; failed=0; \
	for t in $(ADAPT_TESTS); do \
	  name=$${t%%:*}; rest=$${t#*:}; bq=$${rest%%:*}; seed=$${rest#*:}; \
	  log=$(MODEL_BUILD)/logs/$$name.bq$$bq.log; \
	  if timeout 600 $(MODEL_BUILD)/bq$$bq/Vpk_tb_top +TEST=$$name +SEED=$$seed $(TOP_RUN_FLAGS) \
	       $(TOP_ARGS) > $$log 2>&1 && grep -q "^PASS $$name" $$log; then \
	    echo "PASS $$name.bq$$bq (model alone)"; pass=$$((pass + 1)); \
	  else \
	    echo "FAIL $$name.bq$$bq (model alone, see $$log)"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$failed failed"; \
	test $$failed -eq 0

test_model_one: $(MODEL_BUILD)/bq$(BQ)/Vpk_tb_top
	@mkdir -p $(MODEL_BUILD)/logs; log=$(MODEL_BUILD)/logs/$(TEST).bq$(BQ).log; \
	if $(MODEL_BUILD)/bq$(BQ)/Vpk_tb_top +TEST=$(TEST) +SEED=$(SEED) $(TOP_RUN_FLAGS) $(TOP_ARGS) \
	     > $$log 2>&1 && grep -q "^PASS $(TEST)" $$log; then \
	  tail -3 $$log; echo "1 passed, 0 failed"; \
	else \
	  tail -40 $$log; echo "0 passed, 1 failed"; exit 1; \
	fi
