# Channel BFM check against the Python channel model, and regeneration of the channel cases.

PYTHON ?= python3
CHANNEL_BUILD := $(or $(BUILD),build)/channel
CHANNEL_SRC := dv/tb/pk_channel_bfm.sv dv/tb/pk_channel_bfm_tb.sv
CHANNEL_CASE := dv/tests/cases/channels/bfm_check.txt

TEST_TARGETS += channel_test

.PHONY: channel_test cases

$(CHANNEL_BUILD)/Vpk_channel_bfm_tb: $(CHANNEL_SRC) dv/mk/channel.mk
	@mkdir -p $(CHANNEL_BUILD)
	$(or $(VERILATOR),verilator) --binary --timing --assert -Wall -Wno-fatal -j $(or $(JOBS),2) \
	  --build-jobs $(or $(JOBS),2) --timescale 1ns/1ps --top-module pk_channel_bfm_tb \
	  --Mdir $(CHANNEL_BUILD)/obj -o ../Vpk_channel_bfm_tb $(CHANNEL_SRC) \
	  > $(CHANNEL_BUILD)/build.log 2>&1 || { tail -40 $(CHANNEL_BUILD)/build.log; exit 1; }

channel_test: $(CHANNEL_BUILD)/Vpk_channel_bfm_tb $(CHANNEL_CASE)
	@set -euo pipefail; \
	timeout 120 ./$(CHANNEL_BUILD)/Vpk_channel_bfm_tb +case=$(CHANNEL_CASE) \
	  > $(CHANNEL_BUILD)/channel_test.log 2>&1 || status=$$?; \
	tail -n 25 $(CHANNEL_BUILD)/channel_test.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(CHANNEL_BUILD)/channel_test.log \
	  || { echo "channel_test: FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "channel_test: exit status $$status"; exit 1; }

# Rewrites every channel, the coefficient banks and the BFM check case
cases:
	$(PYTHON) dv/python/pk_channels.py
