# SYNTHESIS AND LAYOUT ON ASAP7

SYN_TOP ?= pk_dfe_top
SYN_BUILD ?= 1_1_1
SYN_CORES ?= $(shell nproc)
SYN_WORK = $(abspath $(BUILD))/syn/$(SYN_TOP)_$(SYN_BUILD)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_TOP)_$(SYN_BUILD)/base
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(SYN_TOP)_$(SYN_BUILD)/base
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYN_WORK) SYN_TOP=$(SYN_TOP) SYN_BUILD=$(SYN_BUILD) NUM_CORES=$(SYN_CORES)

.PHONY: synth pnr

# The synthesized netlist carries the reset as one unbuffered net, so its
# timing is read after placement has buffered it. The floorplan step would
# otherwise spend hours sizing gates against that net.
synth:
	@mkdir -p $(SYN_WORK)
	@echo "synth $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@$(SYN_FLOW) synth-report > $(SYN_WORK)/synth.log 2>&1 || { tail -30 $(SYN_WORK)/synth.log; exit 1; }
	@$(SYN_FLOW) place SETUP_SLACK_MARGIN=-1000000 > $(SYN_WORK)/place.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/place.log; exit 1; }
	@python3 syn/report.py synth $(SYN_REPORTS) $(SYN_LOGS)

pnr:
	@mkdir -p $(SYN_WORK)
	@echo "pnr $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@$(SYN_FLOW) > $(SYN_WORK)/pnr.log 2>&1 || { tail -30 $(SYN_WORK)/pnr.log; exit 1; }
	@python3 syn/report.py pnr $(SYN_REPORTS) $(SYN_LOGS)
