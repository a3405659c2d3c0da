# Unit test of the echo canceller against its integer model, and its window through the APB slave.

EC_BUILD := $(BUILD)/ec
EC_SEED ?= 5
EC_SRC := rtl/pk_ec_store.v rtl/pk_ec.v dv/chk/pk_ec_chk.sv dv/unit/ec/tb_ec.sv
EC_TOP_SRC := dv/chk/pk_regs_chk.sv dv/chk/pk_ec_chk.sv dv/unit/ec/tb_ec_top.sv
EC_VFLAGS := --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
  --x-assign unique --x-initial unique -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC $(INC) --timescale 1ns/1ps

TEST_TARGETS += test_ec
COV_RUNS += test_ec
COV_DATA += $(EC_BUILD)/coverage.dat $(EC_BUILD)/coverage_top.dat

.PHONY: test_ec

$(EC_BUILD)/Vtb_ec: $(EC_SRC) rtl/include/pk_defs.vh rtl/include/pk_regmap.vh dv/mk/ec.mk $(COV_DEPS)
	@mkdir -p $(EC_BUILD)
	$(VERILATOR) $(EC_VFLAGS) --top-module tb_ec --Mdir $(EC_BUILD)/obj -o ../Vtb_ec $(EC_SRC) $(COV_UNIT) \
	  > $(EC_BUILD)/build.log 2>&1 || { tail -40 $(EC_BUILD)/build.log; exit 1; }

$(EC_BUILD)/Vtb_ec_top: $(EC_TOP_SRC) $(wildcard rtl/*.v rtl/include/*.vh) $(RTL_F) dv/mk/ec.mk \
  $(COV_DEPS)
	@mkdir -p $(EC_BUILD)
	$(VERILATOR) $(EC_VFLAGS) --top-module tb_ec_top --Mdir $(EC_BUILD)/obj_top -o ../Vtb_ec_top \
	  -f $(RTL_F) $(EC_TOP_SRC) $(COV_UNIT) > $(EC_BUILD)/build_top.log 2>&1 \
	  || { tail -40 $(EC_BUILD)/build_top.log; exit 1; }

test_ec: $(EC_BUILD)/Vtb_ec $(EC_BUILD)/Vtb_ec_top
	@set -euo pipefail; rm -f $(EC_BUILD)/coverage.dat $(EC_BUILD)/coverage_top.dat; \
	timeout 300 $(EC_BUILD)/Vtb_ec +verilator+rand+reset+2 +verilator+seed+$(EC_SEED) +SEED=$(EC_SEED) \
	  +verilator+error+limit+1000 $(call cov_file,$(EC_BUILD)/coverage.dat) \
	  > $(EC_BUILD)/test_ec.log 2>&1 || status=$$?; \
	tail -n 25 $(EC_BUILD)/test_ec.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(EC_BUILD)/test_ec.log \
	  || { echo "test_ec: FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_ec: exit status $$status"; exit 1; }; \
	timeout 60 $(EC_BUILD)/Vtb_ec_top +verilator+rand+reset+2 +verilator+seed+$(EC_SEED) \
	  $(call cov_file,$(EC_BUILD)/coverage_top.dat) > $(EC_BUILD)/test_ec_top.log 2>&1 || status=$$?; \
	tail -n 5 $(EC_BUILD)/test_ec_top.log; \
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(EC_BUILD)/test_ec_top.log \
	  || { echo "test_ec: window through the APB slave FAILED"; exit 1; }; \
	[ "$${status:-0}" -eq 0 ] || { echo "test_ec: window test exit status $$status"; exit 1; }

# Float64 runs of the canceller under double talk from the first symbol (outside CI, about an hour)
.PHONY: float_echo
float_echo:
	$(PYTHON) dv/python/pk_float_echo.py --channels ch33,ch17,ch27 --forms fxs,path,fixed \
	  --mu 0,0.2,0.4,0.6,0.8,0.95 --ppm 0,200,-200 --symbols 30000 --raw 6,8,10 --err 8,10,12
	$(PYTHON) dv/python/pk_float_echo.py --channels ch33 --forms fxs --mu 0.5 --ppm 0,200,-200 \
	  --symbols 30000 --raw 6,8,10 --err 8,10,12 --extra 27
	for err in 4,6,8 8,10,12; do for extra in 0 27; do \
	  $(PYTHON) dv/python/pk_float_echo.py --channels ch33 --forms fxs --mu 0.4 --symbols 16000 \
	    --train 12000 --raw 6,8,10 --err $$err --extra $$extra --jobs 1; done; done
