# SYNTHESIS AND LAYOUT ON ASAP7

SYN_TOP ?= pk_dfe_top
SYN_BUILD ?= 1_1_1
SYN_CORES ?= $(shell nproc)
SYN_WORK = $(abspath $(BUILD))/syn/$(SYN_TOP)_$(SYN_BUILD)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_TOP)_$(SYN_BUILD)/base
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(SYN_TOP)_$(SYN_BUILD)/base
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_TOP)_$(SYN_BUILD)/base

# Yosys's abc can hang on a dumb terminal or a long temporary path.
SYN_FLOW = TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(SYN_WORK) SYN_TOP=$(SYN_TOP) SYN_BUILD=$(SYN_BUILD) NUM_CORES=$(SYN_CORES)

.PHONY: synth synth_sta pnr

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

# Slow-corner libraries of the mapping, read by OpenSTA
SYN_SS_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)

# Synthesis alone and OpenSTA on its netlist, without wires. It is the quick
# read of a unit before placement.
synth_sta:
	@mkdir -p $(SYN_WORK)
	@echo "synth_sta $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@$(SYN_FLOW) synth-report > $(SYN_WORK)/synth.log 2>&1 || { tail -30 $(SYN_WORK)/synth.log; exit 1; }
	@STA_LIBS="$(SYN_SS_LIBS)" STA_NETLIST=$(SYN_RESULTS)/1_2_yosys.v STA_TOP=$(SYN_TOP) \
	  STA_SDC=$(abspath syn/constraint.sdc) sta -no_init -exit syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/sta.log; exit 1; }
	@python3 syn/report.py sta $(SYN_REPORTS) $(SYN_WORK)/sta.log

pnr:
	@mkdir -p $(SYN_WORK)
	@echo "pnr $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@$(SYN_FLOW) > $(SYN_WORK)/pnr.log 2>&1 || { tail -30 $(SYN_WORK)/pnr.log; exit 1; }
	@python3 syn/report.py pnr $(SYN_REPORTS) $(SYN_LOGS)
