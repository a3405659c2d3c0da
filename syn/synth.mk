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

.PHONY: synth synth_sta syn_netlist pnr pnr_report pnr_units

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

# Libraries of both corners, read by OpenSTA
syn_libs = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz OA_RVT_$(1)_nldm_211120.lib.gz \
  SEQ_RVT_$(1)_nldm_220123.lib SIMPLE_RVT_$(1)_nldm_211120.lib.gz)

# Synthesis alone and OpenSTA on its netlist at both corners, without wires.
# It is the quick read of a unit before placement.
synth_sta:
	@mkdir -p $(SYN_WORK)
	@echo "synth_sta $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@$(SYN_FLOW) synth-report > $(SYN_WORK)/synth.log 2>&1 || { tail -30 $(SYN_WORK)/synth.log; exit 1; }
	@STA_LIBS="$(call syn_libs,SS)" STA_FAST_LIBS="$(call syn_libs,FF)" STA_NETLIST=$(SYN_RESULTS)/1_2_yosys.v STA_TOP=$(SYN_TOP) \
	  STA_SDC=$(abspath syn/constraint.sdc) sta -no_init -exit syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/sta.log; exit 1; }
	@python3 syn/report.py sta $(SYN_REPORTS) $(SYN_WORK)/sta.log

# The wall time and the commit are kept beside the run for the results table.
# Synthesis alone, for the gate-level runs
syn_netlist:
	@mkdir -p $(SYN_WORK)
	@echo "synth $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@$(SYN_FLOW) synth > $(SYN_WORK)/synth.log 2>&1 || { tail -30 $(SYN_WORK)/synth.log; exit 1; }

pnr:
	@mkdir -p $(SYN_WORK)
	@echo "pnr $(SYN_TOP) build $(SYN_BUILD) in $(SYN_WORK)"
	@git log -1 --format=%h > $(SYN_WORK)/commit
	@date +%s > $(SYN_WORK)/start
	@$(SYN_FLOW) > $(SYN_WORK)/pnr.log 2>&1 || { tail -30 $(SYN_WORK)/pnr.log; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(SYN_WORK)/start) )) > $(SYN_WORK)/seconds
	@$(MAKE) --no-print-directory pnr_report SYN_TOP=$(SYN_TOP) SYN_BUILD=$(SYN_BUILD) BUILD=$(BUILD)

# Per-corner timing and open nets of a finished run, then the verdict
pnr_report:
	@$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/corners.tcl) RUN_LOG_NAME_STEM=corners > $(SYN_WORK)/corners.out 2>&1 \
	  || { tail -30 $(SYN_WORK)/corners.out; exit 1; }
	@python3 syn/report.py pnr $(SYN_REPORTS) $(SYN_LOGS) $(SYN_WORK)

# PIECES
# A unit past 40,000 cells is laid out by its submodules. The logic that pk_ec,
# pk_adapt and pk_mon keep outside their submodules is not covered by a piece.
PNR_PIECES ?= pk_dfe pk_ffe pk_lc pk_seq pk_seq_strobe pk_tr pk_regs \
  pk_mon_bank pk_mon_prop pk_mon_recip pk_mon_project pk_mon_region \
  pk_ec_store pk_adapt_sens pk_adapt_lane

# Pieces run one after another, and a failing piece does not stop the rest.
pnr_units:
	@failed=""; \
	for piece in $(PNR_PIECES); do \
	  $(MAKE) --no-print-directory pnr SYN_TOP=$$piece SYN_BUILD=$(SYN_BUILD) SYN_CORES=$(SYN_CORES) \
	    BUILD=$(BUILD) || failed="$$failed $$piece"; \
	done; \
	echo "pieces: $(words $(PNR_PIECES)), failed:$${failed:- none}"; \
	test -z "$$failed"
