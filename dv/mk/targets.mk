# Accuracy and convergence targets of the adaptive equalizer against the float64 model tables.

PYTHON ?= python3
TARGET_BUILD := $(or $(BUILD),build)/targets
TARGET_BIN := build/top/b0_0_1/Vpk_tb_top  # the 0_0_1 build of top.mk
ADAPT_CASES := dv/tests/cases/adapt
TARGET_REPORT := $(PYTHON) dv/python/pk_accuracy_report.py

# One table row gives the channel, noise, seed and run plan of one run, columns 1 to 7 and 15
TARGET_COLUMNS := cut -d' ' -f1-7,15
target_args = +CHANNEL=$$1 +SIGMA=$$2 +SEED=$$3 +TRAIN_LEN=$$4 +SYMBOLS=$$5 +WIN_START=$$6 \
  +WIN_END=$$7 +TRAIN_MIN=$$8

.PHONY: accuracy accuracy_cold convergence test_accuracy_short test_convergence_short \
	test_convergence_cold_short float_tables float_tables_cold

TEST_TARGETS += test_accuracy_short test_convergence_short test_convergence_cold_short
COV_RUNS += test_accuracy_short test_convergence_short test_convergence_cold_short
COV_DATA += $(TARGET_BUILD)/accuracy_short.dat $(TARGET_BUILD)/convergence_short.dat \
  $(TARGET_BUILD)/convergence_cold_short.dat

# All 40 channels, ACCURACY_JOBS runs at a time
ACCURACY_JOBS ?= 2

accuracy: $(TARGET_BIN)
	@mkdir -p $(TARGET_BUILD)/accuracy; \
	grep -v '^//' $(ADAPT_CASES)/accuracy.txt | $(TARGET_COLUMNS) | \
	xargs -P $(ACCURACY_JOBS) -L 1 sh -c 'timeout 10800 $(TARGET_BIN) +TEST=accuracy $(target_args) \
	  $(TOP_RUN_FLAGS) $(call cov_file,$(TARGET_BUILD)/accuracy/$$1.dat) > $(TARGET_BUILD)/accuracy/$$1.log 2>&1; \
	  echo "$$1 finished, status $$?"' run; \
	$(TARGET_REPORT) accuracy $(ADAPT_CASES)/accuracy.txt $(TARGET_BUILD)/accuracy

# The worst channel at the noise level where the float model reaches 24 dB, from the cold start of
# the specification, with lock within 150,000 symbols of reset and no lock drop to the end
convergence: $(TARGET_BIN)
	@mkdir -p $(TARGET_BUILD); \
	set -- $$(grep -v '^//' $(ADAPT_CASES)/convergence.txt | $(TARGET_COLUMNS)); \
	timeout 21600 $(TARGET_BIN) +TEST=convergence $(target_args) +LIMIT=150000 +HOLD_LOCK \
	  +STARTUP=startup_cold.txt $(TOP_RUN_FLAGS) $(call cov_file,$(TARGET_BUILD)/convergence.dat) \
	  > $(TARGET_BUILD)/convergence.log 2>&1; \
	$(TARGET_REPORT) convergence $(ADAPT_CASES)/convergence.txt $(TARGET_BUILD)/convergence.log

# All 40 channels from the cold start, ACCURACY_COLD_JOBS runs at a time
ACCURACY_COLD_JOBS ?= 3

accuracy_cold: $(TARGET_BIN)
	@mkdir -p $(TARGET_BUILD)/accuracy_cold; \
	grep -v '^//' $(ADAPT_CASES)/accuracy_cold.txt | $(TARGET_COLUMNS) | \
	xargs -P $(ACCURACY_COLD_JOBS) -L 1 sh -c 'timeout 21600 $(TARGET_BIN) +TEST=accuracy $(target_args) \
	  +STARTUP=startup_cold.txt $(TOP_RUN_FLAGS) $(call cov_file,$(TARGET_BUILD)/accuracy_cold/$$1.dat) \
	  > $(TARGET_BUILD)/accuracy_cold/$$1.log 2>&1; \
	  echo "$$1 finished, status $$?"' run; \
	$(TARGET_REPORT) accuracy $(ADAPT_CASES)/accuracy_cold.txt $(TARGET_BUILD)/accuracy_cold

# CI: one light channel with a short SNR window
test_accuracy_short: $(TARGET_BIN)
	@mkdir -p $(TARGET_BUILD)/accuracy_short; \
	set -- $$(grep -v '^//' $(ADAPT_CASES)/accuracy_short.txt | $(TARGET_COLUMNS)); \
	rm -f $(TARGET_BUILD)/accuracy_short.dat; \
	timeout 600 $(TARGET_BIN) +TEST=accuracy $(target_args) $(TOP_RUN_FLAGS) \
	  $(call cov_file,$(TARGET_BUILD)/accuracy_short.dat) > $(TARGET_BUILD)/accuracy_short/$$1.log 2>&1; \
	$(TARGET_REPORT) accuracy $(ADAPT_CASES)/accuracy_short.txt $(TARGET_BUILD)/accuracy_short

# CI: the convergence run with a shorter TRAIN, which must lock within 3,000 symbols of the float
# model
test_convergence_short: $(TARGET_BIN)
	@mkdir -p $(TARGET_BUILD); \
	set -- $$(grep -v '^//' $(ADAPT_CASES)/convergence_short.txt | $(TARGET_COLUMNS)); \
	rm -f $(TARGET_BUILD)/convergence_short.dat; \
	timeout 600 $(TARGET_BIN) +TEST=convergence $(target_args) +LIMIT=$$5 \
	  $(TOP_RUN_FLAGS) $(call cov_file,$(TARGET_BUILD)/convergence_short.dat) \
	  > $(TARGET_BUILD)/convergence_short.log 2>&1; \
	$(TARGET_REPORT) convergence $(ADAPT_CASES)/convergence_short.txt \
	  $(TARGET_BUILD)/convergence_short.log

# CI: a light channel from the cold start with a shorter TRAIN, which must lock and then hold lock
test_convergence_cold_short: $(TARGET_BIN)
	@mkdir -p $(TARGET_BUILD); \
	set -- $$(grep -v '^//' $(ADAPT_CASES)/convergence_cold_short.txt | $(TARGET_COLUMNS)); \
	rm -f $(TARGET_BUILD)/convergence_cold_short.dat; \
	timeout 900 $(TARGET_BIN) +TEST=convergence $(target_args) +LIMIT=$$5 +HOLD_LOCK \
	  +STARTUP=startup_cold.txt $(TOP_RUN_FLAGS) $(call cov_file,$(TARGET_BUILD)/convergence_cold_short.dat) \
	  > $(TARGET_BUILD)/convergence_cold_short.log 2>&1; \
	$(TARGET_REPORT) convergence $(ADAPT_CASES)/convergence_cold_short.txt \
	  $(TARGET_BUILD)/convergence_cold_short.log

# Rewrite the float64 tables and the start-up configurations
float_tables:
	$(PYTHON) dv/python/pk_float_adapt.py --write

float_tables_cold:
	$(PYTHON) dv/python/pk_float_adapt.py --write-cold --jobs 3
