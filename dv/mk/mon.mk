# Unit test of the bank manager, pk_mon.

MON_DIR := $(BUILD)/mon
MON_BIN := $(MON_DIR)/obj/Vtb_mon
MON_SRC := rtl/pk_mon.v rtl/pk_mon_region.v rtl/pk_mon_project.v rtl/pk_mon_recip.v rtl/pk_mon_prop.v \
  rtl/pk_mon_bank.v \
  dv/chk/pk_mon_chk.sv dv/unit/mon/mon_bench.sv dv/unit/mon/tb_mon.sv

TEST_TARGETS += test_mon
COV_RUNS += test_mon
COV_DATA += $(MON_DIR)/coverage.dat

.PHONY: test_mon

$(MON_BIN): $(MON_SRC) $(wildcard rtl/include/*.vh) dv/mk/mon.mk $(COV_DEPS)
	@mkdir -p $(MON_DIR)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) $(INC) \
	  --x-assign unique --x-initial unique -Wno-UNOPTFLAT \
	  --top-module tb_mon -Mdir $(MON_DIR)/obj -o Vtb_mon $(MON_SRC) $(COV_UNIT) \
	  > $(MON_DIR)/build.log 2>&1 \
	  || { tail -40 $(MON_DIR)/build.log; exit 1; }

# The summary line is repeated last, after the simulator's own messages.
test_mon: $(MON_BIN)
	@set -uo pipefail; rm -f $(MON_DIR)/coverage.dat; \
	$(MON_BIN) +verilator+rand+reset+2 +verilator+seed+5 +verilator+error+limit+100000 \
	  +verilator+quiet $(call cov_file,$(MON_DIR)/coverage.dat) > $(MON_DIR)/test.log 2>&1; rc=$$?; \
	grep -v '^PASS ' $(MON_DIR)/test.log | grep -Ev '^[0-9]+ passed, [0-9]+ failed$$' || true; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(MON_DIR)/test.log | tail -1); \
	if [ -z "$$line" ]; then echo "test_mon: no summary line (exit $$rc)"; echo "0 passed, 1 failed"; exit 1; fi; \
	echo "$$line"; \
	if [ $$rc -ne 0 ] || ! echo "$$line" | grep -q ' 0 failed$$'; then exit 1; fi
