# Top-level tests against the reference model.

TOP_BUILD := build/top
TOP_RTL_ARGS = $(if $(wildcard rtl/pk_dfe.f),-f rtl/pk_dfe.f,$(wildcard rtl/*.v))
TOP_RTL_DEPS = $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh)
TOP_CHK := $(wildcard dv/chk/*.sv)
TOP_TB := dv/model/pk_ref_pkg.sv dv/tb/pk_apb_bfm.sv dv/tb/pk_tx_bfm.sv dv/tb/pk_channel_bfm.sv \
	dv/tb/pk_tb_top.sv dv/tb/pk_tb_coverage.cpp
TOP_TB_DEPS := $(TOP_TB) $(wildcard dv/model/*.svh) dv/tb/pk_tb_lib.svh $(wildcard dv/tests/*.sv) \
	dv/mk/top.mk $(COV_DEPS)
TOP_JOBS ?= 2
VERILATE_LOCK ?= $(TOP_BUILD)/verilate.lock
VERILATE_SLOTS ?= 1
VERILATE_MEM_KB ?= 17000000
TOP_OPT ?= -O1
TOP_BIG_CPP_KB ?= 4000
TOP_VFLAGS = --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	-j $(TOP_JOBS) --output-split 10000 --output-split-cfuncs 1000 \
	+incdir+rtl/include +incdir+dv/tb +incdir+dv/tests +incdir+dv/model \
	--x-assign unique --x-initial unique --top-module pk_tb_top $(COV_VFLAGS)
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7 +verilator+error+limit+1000

# Builds are named EC_ENABLE_TR_ENABLE_BIQUAD_ENABLE, and those with the longest runs start first
TOP_CONFIGS := 0_0_1 0_1_1 1_1_1 1_0_1 0_0_0

# test name, build, seed
TOP_TESTS := \
	main_clean:0_0_1:11 main_noise:0_0_1:12 main_impulse:0_0_1:13 main_agc:0_0_1:14 \
	main_saturate:0_0_1:16 \
	cursor_masks:0_0_1:21 \
	apb_regs:0_0_1:31 apb_errors:0_0_1:32 apb_commit:0_0_1:33 apb_capture:0_0_1:34 \
	apb_read_events:0_0_1:37 \
	reset_hard:0_0_1:41 reset_soft:0_0_1:42 reset_apb_edges:0_0_1:43 reset_test_mode:0_0_1:44 \
	reset_dec_hold:0_0_1:45 reset_dec_hold:0_0_0:46 reset_dec_hold:1_1_1:47 \
	strobe_offgrid:0_0_1:51 strobe_missing:0_0_1:52 strobe_stop_data:0_0_1:53 \
	strobe_stop_agc:0_0_1:54 strobe_budget:0_0_1:55 strobe_budget_states:0_0_1:56 \
	bank_restart:0_0_1:61 bank_rollback_cmd:0_0_1:62 bank_rollback_mse:0_0_1:63 \
	bank_relock:0_0_1:64 bank_rmax:0_0_1:65 \
	main_clean:0_0_0:15 cursor_masks:0_0_0:22 apb_regs:0_0_0:35 apb_errors:0_0_0:36 \
	bank_rmax:0_0_0:66 \
	ec_converge:1_0_1:71 ec_window:1_0_1:72 ec_tx_faults:1_0_1:73 ec_reset:1_0_1:74 \
	main_clean:1_0_1:75 apb_regs:1_0_1:76 apb_read_events:1_0_1:77 reset_apb_edges:1_0_1:78 \
	ec_err_switch:1_0_1:79 \
	tr_acquire_phase:0_1_1:81 tr_acquire_fast:0_1_1:82 tr_acquire_slow:0_1_1:83 \
	tr_slip:0_1_1:84 tr_cursor_slips:0_1_1:85 tr_drift:0_1_1:86 apb_regs:0_1_1:87 \
	tr_acquire_fast:1_1_1:91 tr_acquire_slow:1_1_1:92 tr_slip:1_1_1:93 tr_cursor_slips:1_1_1:94 \
	tr_drift:1_1_1:95 ec_converge:1_1_1:96 \
	tr_settle_m100:0_1_1:101 tr_settle_p100:0_1_1:102 tr_slip_tails_m200:0_1_1:103 \
	tr_slip_tails_p200:1_1_1:104 tr_hold:1_1_1:97 tr_gear_len:1_1_1:98 \
	tr_cursor0_slips:0_1_1:88 tr_cursor0_slips:1_1_1:99

# Tail sections, adaptation and proposals
TOP_TESTS += \
	adapt_startup:0_0_1:171 tails_fixed:0_0_1:172 tails_fixed:0_0_0:173 adapt_recovery:0_0_1:174 \
	adapt_project:0_0_1:175 adapt_biquad_merge:0_0_1:176 adapt_impulse_handover:0_0_1:177 \
	adapt_commit_rollback:0_0_1:178 tail_sat_limit:0_0_1:179 adapt_freeze:0_0_1:180 \
	adapt_gears:0_0_1:181 adapt_startup:0_0_0:182 adapt_startup_inverted:0_0_1:183 \
	tail_bq_shift:0_0_1:184

# Long versions, outside the per-landing run
TOP_LONG_TESTS := \
	ec_converge:1_0_1:171 ec_tx_faults:1_0_1:173 \
	ec_err_cold:1_0_1:271 ec_err_cold_fast:1_1_1:272 ec_err_cold_slow:1_1_1:273 \
	ec_err_restart:1_0_1:274 ec_err_drift:1_0_1:275 \
	tr_acquire_fast:0_1_1:182 tr_acquire_slow:0_1_1:183 tr_slip:0_1_1:184 \
	tr_cursor_slips:0_1_1:185 tr_drift:0_1_1:186 \
	tr_acquire_fast:1_1_1:191 tr_acquire_slow:1_1_1:192 tr_slip:1_1_1:193 tr_drift:1_1_1:195 \
	tr_settle_m200:0_1_1:201 tr_settle_m100:0_1_1:202 tr_settle_0:0_1_1:203 \
	tr_settle_p100:0_1_1:204 tr_settle_p200:0_1_1:205 \
	tr_cold_m200:0_1_1:211 tr_cold_p200:0_1_1:212 tr_cold_m200:1_1_1:213 tr_cold_p200:1_1_1:214 \
	tr_slip_tails_m200:0_1_1:221 tr_slip_tails_p200:0_1_1:222 tr_slip_tails_m200:1_1_1:223 \
	tr_slip_tails_p200:1_1_1:224 tr_cursor_slips:1_1_1:194 \
	tr_cursor0_slips:0_1_1:188 tr_cursor0_slips:1_1_1:199
TOP_LONG_ARGS := +LEN=20

CONFIG ?= 0_0_1
TEST ?= main_clean
SEED ?= 1
TOP_ARGS ?=

.PHONY: test_top test_top_long test_top_one top_build

TEST_TARGETS += test_top

top_bin = $(TOP_BUILD)/b$(1)/Vpk_tb_top

# The defines select the build, so every configuration has its own object folder and a
# change of the RTL or the testbench rebuilds each configuration once.
#
# Verilator needs up to 16 GB for this testbench with coverage, so at most VERILATE_SLOTS
# generation steps (one unless raised) run at once over all trees that share VERILATE_LOCK.
# A further one starts only while VERILATE_MEM_KB is free, room for itself and for a step
# that started just before and has not grown yet.
top_locks = $(wordlist 1,$(VERILATE_SLOTS),$(VERILATE_LOCK) $(patsubst %,$(VERILATE_LOCK).%,1 2 3 4 5 6))

# The test tasks are inlined into one coroutine of about 18 MB of C++, which takes gcc over ten
# minutes at -O1 and under two at -O0. Generated files above TOP_BIG_CPP_KB are therefore
# compiled at -O0, with the plain header because the precompiled one is built at TOP_OPT.
$(TOP_BUILD)/b%/Vpk_tb_top: $(TOP_RTL_DEPS) $(TOP_TB_DEPS) $(TOP_CHK)
	@mkdir -p $(TOP_BUILD)/b$*
	@b=$*; ec=$${b%%_*}; rest=$${b#*_}; tr=$${rest%%_*}; bq=$${rest#*_}; dir=$(TOP_BUILD)/b$*; \
	echo "verilate top EC_ENABLE=$$ec TR_ENABLE=$$tr BIQUAD_ENABLE=$$bq"; \
	{ rc=200; \
	  while [ $$rc -eq 200 ]; do \
	    for lock in $(top_locks); do \
	      if [ $$lock != $(VERILATE_LOCK) ] && \
	         [ $$(awk '/^MemAvailable/ {print $$2}' /proc/meminfo) -lt $(VERILATE_MEM_KB) ]; then continue; fi; \
	      flock -n -E 200 $$lock verilator $(filter-out --binary,$(TOP_VFLAGS)) --cc --exe --main \
	        +define+PK_EC_ENABLE=$$ec +define+PK_TR_ENABLE=$$tr +define+PK_BIQUAD_ENABLE=$$bq \
	        -Mdir $$dir -o Vpk_tb_top $(TOP_TB) $(TOP_RTL_ARGS) $(TOP_CHK); \
	      rc=$$?; [ $$rc -eq 200 ] || break; \
	    done; \
	    [ $$rc -ne 200 ] || sleep 2; \
	  done; \
	  [ $$rc -eq 0 ] \
	  && { echo "OPT_FAST := $(TOP_OPT)"; \
	       for f in $$(sed -n 's/^  \(.*\) \\$$/\1/p' $$dir/Vpk_tb_top_classes.mk); do \
	         [ -f $$dir/$$f.cpp ] && [ $$(du -k $$dir/$$f.cpp | cut -f1) -gt $(TOP_BIG_CPP_KB) ] || continue; \
	         case $$f in *Slow*) continue;; esac; \
	         echo "$$f.o: private OPT_FAST := -O0"; \
	         echo "$$f.o: private VK_PCH_I_FAST := -include Vpk_tb_top__pch.h"; \
	       done; } > $$dir/top_opt.mk \
	  && $(MAKE) --no-print-directory -C $$dir -f Vpk_tb_top.mk -f top_opt.mk -j $(TOP_JOBS); } \
	  > $$dir.build.log 2>&1 \
	  || { tail -40 $$dir.build.log; rm -f $@; exit 1; }

top_build: $(foreach c,$(TOP_CONFIGS),$(call top_bin,$(c)))

# Every run is its own target, so make spreads the builds and the runs over
# the jobs it has, and a run that did not change is not repeated. A run listed
# in TOP_XFAIL is a known failure: it runs and is reported, and does not fail
# test_top (see the known issues). Each entry is the run id and the words of
# its expected errors, separated by colons, with underscores for spaces. The run
# counts as known only while every testbench error in its log carries one of
# those texts, and no checker assertion or other message at error level fired.
TOP_XFAIL := \
	tr_cursor0_slips.0_1_1:no_lock_within_6000_decisions \
	tr_cursor0_slips.1_1_1:no_lock_within_6000_decisions \
	tr_cursor_slips.1_1_1:lock_dropped_while_the_loop_tracks \
	ec_err_switch.1_0_1:while_the_canceller_tracks:canceller_misadjustment

top_field = $(word $(2),$(subst :, ,$(1)))

# top_case: name, build, seed, result suffix, timeout, extra arguments
define top_case
$(TOP_BUILD)/res/$(1).$(2)$(4).res: $(call top_bin,$(2)) $(wildcard dv/tests/cases/*/*)
	@mkdir -p $(TOP_BUILD)/res $(TOP_BUILD)/logs; log=$(TOP_BUILD)/logs/$(1).$(2)$(4).log; \
	rm -f $(TOP_BUILD)/logs/$(1).$(2)$(4).dat; \
	if timeout $(5) $(call top_bin,$(2)) +TEST=$(1) +SEED=$(3) $(TOP_RUN_FLAGS) $(6) $(TOP_ARGS) \
	     $(call cov_file,$(TOP_BUILD)/logs/$(1).$(2)$(4).dat) \
	     > $$$$log 2>&1 && grep -q "^PASS $(1)" $$$$log; then \
	  echo "PASS $(1).$(2)" > $$@; \
	else \
	  echo "FAIL $(1).$(2) (see $$$$log)" > $$@; \
	fi; \
	cat $$@
endef

$(foreach t,$(TOP_TESTS),$(eval $(call top_case,$(call top_field,$(t),1),$(call top_field,$(t),2),$(call top_field,$(t),3),,600,)))
$(foreach t,$(TOP_LONG_TESTS),$(eval $(call top_case,$(call top_field,$(t),1),$(call top_field,$(t),2),$(call top_field,$(t),3),.long,7200,$(TOP_LONG_ARGS))))

top_results = $(foreach t,$(1),$(TOP_BUILD)/res/$(call top_field,$(t),1).$(call top_field,$(t),2)$(2).res)

COV_RUNS += $(call top_results,$(TOP_TESTS))
COV_TARGETS += test_top
COV_DATA += $(foreach t,$(TOP_TESTS),$(TOP_BUILD)/logs/$(call top_field,$(t),1).$(call top_field,$(t),2).dat)

# top_summary: result files; a failure outside TOP_XFAIL fails the target
define top_summary
	@pass=0; failed=0; known=0; \
	for r in $(1); do \
	  read -r verdict id rest < $$r; \
	  log=$${rest#(see }; log=$${log%)}; \
	  texts=$$(printf '%s\n' $(TOP_XFAIL) | awk -F: -v id="$$id" '$$1 == id {for (i = 2; i <= NF; i++) print $$i}'); \
	  count=$$([ -f "$$log" ] && sed -n 's/^FAIL .* (\([0-9]*\) errors)$$/\1/p' $$log); \
	  if [ "$$verdict" = PASS ]; then \
	    pass=$$((pass + 1)); [ -z "$$texts" ] || echo "listed as a known failure, passed: $$id"; \
	  elif [ -n "$$texts" ] && [ -n "$$count" ] && [ $$(grep -c ' ERROR ' $$log) -eq $$count ] \
	       && ! grep ' ERROR ' $$log | tr ' ' _ | grep -vqF "$$texts" \
	       && [ $$(grep -c 'Assertion failed' $$log) -eq 1 ] && [ $$(grep -c '%Error' $$log) -eq 1 ]; then \
	    known=$$((known + 1)); echo "known failure: $$id: $$count errors, first: $$(grep -m1 ' ERROR ' $$log)"; \
	  else failed=$$((failed + 1)); echo "FAIL $$id $$rest"; fi; \
	done; \
	echo "top: $$pass passed, $$failed failed, $$known known failures"; \
	test $$failed -eq 0
endef

test_top: $(call top_results,$(TOP_TESTS))
	$(call top_summary,$^)

test_top_long: $(call top_results,$(TOP_LONG_TESTS),.long)
	$(call top_summary,$^)

test_top_one: $(call top_bin,$(CONFIG))
	@mkdir -p $(TOP_BUILD)/logs; log=$(TOP_BUILD)/logs/$(TEST).$(CONFIG).log; \
	if $(call top_bin,$(CONFIG)) +TEST=$(TEST) +SEED=$(SEED) $(TOP_RUN_FLAGS) $(TOP_ARGS) \
	     $(call cov_file,$(TOP_BUILD)/logs/$(TEST).$(CONFIG).dat) > $$log 2>&1 && grep -q "^PASS $(TEST)" $$log; then \
	  tail -3 $$log; echo "1 passed, 0 failed"; \
	else \
	  tail -40 $$log; echo "0 passed, 1 failed"; exit 1; \
	fi

# The testbench and the model alone, with the model standing in for the design
MODEL_BUILD := $(TOP_BUILD)/model
MODEL_VFLAGS ?= -MAKEFLAGS OPT_FAST=-O1

$(MODEL_BUILD)/b%/Vpk_tb_top: $(TOP_TB_DEPS)
	@mkdir -p $(MODEL_BUILD)/b$*
	@b=$*; ec=$${b%%_*}; rest=$${b#*_}; tr=$${rest%%_*}; bq=$${rest#*_}; \
	echo "verilate model alone EC_ENABLE=$$ec TR_ENABLE=$$tr BIQUAD_ENABLE=$$bq"; \
	verilator $(TOP_VFLAGS) $(MODEL_VFLAGS) +define+PK_MODEL_ONLY +define+PK_EC_ENABLE=$$ec \
	  +define+PK_TR_ENABLE=$$tr +define+PK_BIQUAD_ENABLE=$$bq -Mdir $(MODEL_BUILD)/b$* \
	  -o Vpk_tb_top $(TOP_TB) > $(MODEL_BUILD)/b$*.build.log 2>&1 \
	  || { tail -40 $(MODEL_BUILD)/b$*.build.log; rm -f $@; exit 1; }

.PHONY: model_check model_one

model_one: $(MODEL_BUILD)/b$(CONFIG)/Vpk_tb_top
	@mkdir -p $(MODEL_BUILD)/logs; log=$(MODEL_BUILD)/logs/$(TEST).$(CONFIG).log; \
	if $(MODEL_BUILD)/b$(CONFIG)/Vpk_tb_top +TEST=$(TEST) +SEED=$(SEED) $(TOP_RUN_FLAGS) \
	     $(TOP_ARGS) $(call cov_file,$(MODEL_BUILD)/logs/$(TEST).$(CONFIG).dat) > $$log 2>&1 && grep -q "^PASS $(TEST)" $$log; then \
	  tail -4 $$log; echo "1 passed, 0 failed"; \
	else \
	  tail -40 $$log; echo "0 passed, 1 failed"; exit 1; \
	fi
