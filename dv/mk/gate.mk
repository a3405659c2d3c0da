# Gate-level runs on the synthesized netlist of the whole block. The netlist is made here and never kept.

GATE_BUILD ?= 1_1_1
GATE_TEST ?= apb_regs
GATE_SEED ?= 31
GATE_DIR = $(BUILD)/gate
GATE_NETLIST ?= $(abspath $(BUILD))/syn/pk_dfe_top_$(GATE_BUILD)/results/asap7/pk_dfe_top_$(GATE_BUILD)/base/1_2_yosys.v
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_FIELDS = $(subst _, ,$(GATE_BUILD))
GATE_DEFINES = +define+PK_GATE_EC=$(word 1,$(GATE_FIELDS)) +define+PK_GATE_TR=$(word 2,$(GATE_FIELDS)) \
	+define+PK_GATE_BQ=$(word 3,$(GATE_FIELDS))

.PHONY: gate_netlist gate_x gate_test

gate_netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh) syn/config.mk
	@$(MAKE) --no-print-directory syn_netlist SYN_TOP=pk_dfe_top SYN_BUILD=$(GATE_BUILD)

# RESET FROM X IN ICARUS
# The platform's cell models run as they are. Their specify blocks are ignored,
# so the run has zero delay.
gate_x: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@echo "gate_x build $(GATE_BUILD)"
	@iverilog -g2012 -o $(GATE_DIR)/gate_x.vvp -s pk_gate_x_tb dv/gate/pk_gate_x_tb.v $(GATE_NETLIST) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v > $(GATE_DIR)/gate_x.build.log 2>&1 \
	  || { tail -30 $(GATE_DIR)/gate_x.build.log; exit 1; }
	@vvp -n $(GATE_DIR)/gate_x.vvp > $(GATE_DIR)/gate_x.log 2>&1; \
	if grep -q "^PASS gate_x" $(GATE_DIR)/gate_x.log; then \
	  tail -2 $(GATE_DIR)/gate_x.log; echo "1 passed, 0 failed"; \
	else \
	  tail -20 $(GATE_DIR)/gate_x.log; echo "0 passed, 1 failed"; exit 1; \
	fi

# ONE TOP-LEVEL TEST IN VERILATOR
# Verilator does not take the cell models, so Yosys rebuilds the netlist from
# the Liberty functions. The checkers bind to RTL modules and are left out.
$(GATE_DIR)/pk_dfe_top_gate.v: $(GATE_NETLIST) syn/gate_flat.tcl
	@mkdir -p $(GATE_DIR)
	@GATE_LIBS="$(call syn_libs,SS)" GATE_NETLIST=$(GATE_NETLIST) GATE_TOP=pk_dfe_top GATE_OUT=$@ \
	  $(YOSYS) -q -l $(GATE_DIR)/flat.log -c syn/gate_flat.tcl > /dev/null \
	  || { tail -30 $(GATE_DIR)/flat.log; rm -f $@; exit 1; }

gate_test: $(GATE_DIR)/pk_dfe_top_gate.v
	@$(MAKE) --no-print-directory TOP_BUILD=$(GATE_DIR)/top TOP_CHK= \
	  TOP_RTL_ARGS="$(GATE_DEFINES) dv/gate/pk_dfe_top_gate_wrap.v $(GATE_DIR)/pk_dfe_top_gate.v" \
	  TOP_RTL_DEPS="dv/gate/pk_dfe_top_gate_wrap.v $(GATE_DIR)/pk_dfe_top_gate.v" \
	  $(GATE_DIR)/top/b$(GATE_BUILD)/Vpk_tb_top
	@log=$(GATE_DIR)/$(GATE_TEST).$(GATE_BUILD).log; \
	if $(GATE_DIR)/top/b$(GATE_BUILD)/Vpk_tb_top +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) $(TOP_RUN_FLAGS) \
	     > $$log 2>&1 && grep -q "^PASS $(GATE_TEST)" $$log; then \
	  tail -3 $$log; echo "1 passed, 0 failed"; \
	else \
	  tail -40 $$log; echo "0 passed, 1 failed"; exit 1; \
	fi
