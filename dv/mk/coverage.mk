# Line and branch coverage of the RTL over the CI runs, and the cover points of the test plan.

COV_OUT := $(BUILD)/coverage
VERILATOR_COVERAGE ?= verilator_coverage
COV_GOAL ?= 90
COV_NO_RTL := channel_test  # the channel model alone

.PHONY: coverage

# The runs themselves are prerequisites, added after every file has listed them (Makefile).
coverage:
	@set -euo pipefail; mkdir -p $(COV_OUT); missing=0; \
	for t in $(filter-out $(COV_RUNS) $(COV_TARGETS) $(COV_NO_RTL),$(TEST_TARGETS)); do \
	  echo "coverage: test target $$t lists no coverage data"; missing=1; \
	done; \
	for f in $(COV_DATA); do \
	  if [ ! -s $$f ] || ! head -1 $$f | grep -q '^# SystemC::Coverage'; then \
	    echo "coverage: no readable database $$f"; missing=1; \
	  fi; \
	done; \
	[ $$missing -eq 0 ] || { echo "coverage: FAILED"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_OUT)/merged.dat $(COV_DATA) > $(COV_OUT)/merge.log 2>&1 \
	  || { tail -20 $(COV_OUT)/merge.log; echo "coverage: merge FAILED"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write-info $(COV_OUT)/merged.info $(COV_OUT)/merged.dat \
	  >> $(COV_OUT)/merge.log 2>&1 || { tail -20 $(COV_OUT)/merge.log; exit 1; }; \
	rm -rf $(COV_OUT)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COV_OUT)/annotated --annotate-min 1 $(COV_OUT)/merged.dat \
	  >> $(COV_OUT)/merge.log 2>&1 || { tail -20 $(COV_OUT)/merge.log; exit 1; }; \
	echo "coverage: $(words $(COV_DATA)) runs merged, annotated RTL in $(COV_OUT)/annotated"; \
	$(PYTHON) dv/coverage/pk_coverage.py --info $(COV_OUT)/merged.info --dat $(COV_OUT)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --rtl-list $(RTL_F) --cover-source $(COV_SRC) \
	  --goal $(COV_GOAL) --uncovered $(COV_OUT)/uncovered.txt | tee $(COV_OUT)/report.txt
