BUILD ?= build
SEQ_BUILD := $(BUILD)/seq
SEQ_SRC := rtl/pk_seq.v rtl/pk_seq_mse.v rtl/pk_seq_strobe.v rtl/pk_seq_grid.v \
	dv/chk/pk_seq_chk.sv dv/unit/seq/tb_seq_strobe.sv dv/unit/seq/tb_seq_fsm.sv \
	dv/unit/seq/tb_seq.sv
SEQ_INC := rtl/include/pk_defs.vh
SEQ_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 +incdir+rtl/include \
	--x-assign unique --x-initial unique --top-module tb_seq -Mdir $(SEQ_BUILD) -o Vtb_seq
SEQ_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7 +verilator+error+limit+1000

TEST_TARGETS += test_seq
COV_RUNS += test_seq
COV_DATA += $(SEQ_BUILD)/coverage.dat

.PHONY: test_seq

test_seq: $(SEQ_BUILD)/Vtb_seq
	rm -f $(SEQ_BUILD)/coverage.dat
	$(SEQ_BUILD)/Vtb_seq $(SEQ_RUN_FLAGS) $(call cov_file,$(SEQ_BUILD)/coverage.dat)

$(SEQ_BUILD)/Vtb_seq: $(SEQ_SRC) $(SEQ_INC) dv/mk/seq.mk $(COV_DEPS)
	mkdir -p $(SEQ_BUILD)
	verilator $(SEQ_VFLAGS) $(SEQ_SRC) $(COV_UNIT)
