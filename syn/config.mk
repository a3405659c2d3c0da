# TOP AND SNAPSHOT
# The synth and pnr targets set both, for the whole block or for one unit.
SYN_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_REPO := $(abspath $(SYN_CONFIG_DIR)/..)

SYN_TOP ?= pk_dfe_top
SYN_SRC ?= $(SYN_REPO)/build/syn/$(SYN_TOP)/src

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)

export VERILOG_FILES = $(addprefix $(SYN_SRC)/,$(shell grep -E '^[^+#/]' $(SYN_SRC)/rtl/pk_dfe.f 2>/dev/null))
export VERILOG_INCLUDE_DIRS = $(SYN_SRC)/rtl/include
export SDC_FILE = $(SYN_CONFIG_DIR)/constraint.sdc

# Shipped build, only the parameters the chosen top declares
SYN_PARAMS_pk_dfe_top = EC_ENABLE 0 TR_ENABLE 0 BIQUAD_ENABLE 1
SYN_PARAMS_pk_regs = EC_ENABLE 0 TR_ENABLE 0 BIQUAD_ENABLE 1
SYN_PARAMS_pk_mon = BIQUAD_ENABLE 1
export VERILOG_TOP_PARAMS = $(SYN_PARAMS_$(SYN_TOP))

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export ABC_AREA = 0

# An empty adder map keeps the Kogge-Stone carry chains of the generic pass.
# The platform map would rebuild the adders from full-adder cells.
export ADDER_MAP_FILE =

# CORNERS
# Mapping and sizing use the slow corner, and hold is checked at the fast one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 10
