# Formal proofs of the bank manager and the sequencer.

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := mon_region mon_atomic seq_live:prove seq_live:cover
# Each .sby file stops its engines after 270 s, and this limit backs it up.
FORMAL_TIMEOUT ?= 300

.PHONY: formal

# The proofs run side by side, each in its own folder. A proof passes only on
# PASS: a counterexample, a timeout and an undecided induction all fail.
formal:
	@set -uo pipefail; mkdir -p $(FORMAL_DIR); \
	for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; [ "$$task" = "$$proof" ] && task=; \
	  name=$${file}$${task:+_$$task}; \
	  ( start=$$(date +%s); rm -rf $(FORMAL_DIR)/$$name; \
	    timeout $$(( $(FORMAL_TIMEOUT) + 30 )) $(SBY) -d $(FORMAL_DIR)/$$name \
	      dv/formal/$$file.sby $$task > $(FORMAL_DIR)/$$name.log 2>&1; \
	    echo "$$? $$(( $$(date +%s) - start ))" > $(FORMAL_DIR)/$$name.rc ) & \
	done; wait; \
	failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; [ "$$task" = "$$proof" ] && task=; \
	  name=$${file}$${task:+_$$task}; \
	  read rc seconds < $(FORMAL_DIR)/$$name.rc; \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$name/status 2>/dev/null); \
	  if [ "$$rc" = 0 ] && [ "$$status" = PASS ]; then \
	    echo "formal $$name: PASS in $$seconds s"; \
	  else \
	    echo "formal $$name: $${status:-no status} (exit $$rc) after $$seconds s, see $(FORMAL_DIR)/$$name.log"; \
	    grep -E "failed assertion|summary: .*(FAIL|ERROR|TIMEOUT)|ERROR" $(FORMAL_DIR)/$$name.log | tail -5; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
