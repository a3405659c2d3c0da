# DESIGN
SYN_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_REPO := $(abspath $(SYN_CONFIG_DIR)/..)

# Build as EC_TR_BIQUAD, and the top: the whole block or one unit
SYN_BUILD ?= 1_1_1
SYN_TOP ?= pk_dfe_top
SYN_FIELDS := $(subst _, ,$(SYN_BUILD))
SYN_EC := $(word 1,$(SYN_FIELDS))
SYN_TR := $(word 2,$(SYN_FIELDS))
SYN_BQ := $(word 3,$(SYN_FIELDS))

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)_$(SYN_BUILD)
export VERILOG_FILES = $(addprefix $(SYN_REPO)/,$(shell grep -E '^[^+#/]' $(SYN_REPO)/rtl/pk_dfe.f))
export VERILOG_INCLUDE_DIRS = $(SYN_REPO)/rtl/include
export SDC_FILE = $(SYN_CONFIG_DIR)/constraint.sdc

SYN_PARAMS_pk_dfe_top = EC_ENABLE $(SYN_EC) TR_ENABLE $(SYN_TR) BIQUAD_ENABLE $(SYN_BQ)
SYN_PARAMS_pk_regs = $(SYN_PARAMS_pk_dfe_top)
SYN_PARAMS_pk_dfe = BIQUAD_ENABLE $(SYN_BQ)
SYN_PARAMS_pk_mon = BIQUAD_ENABLE $(SYN_BQ)
SYN_PARAMS_pk_adapt = TR_ENABLE $(SYN_TR) BIQUAD_ENABLE $(SYN_BQ)
SYN_PARAMS_pk_seq_strobe = EC_ENABLE $(SYN_EC)
SYN_PARAMS_pk_adapt_sens = BIQUAD_ENABLE $(SYN_BQ)
SYN_PARAMS_pk_mon_bank = BIQUAD_ENABLE $(SYN_BQ)
# pk_mon derives it from the largest rmax, floor(2^44 / 0x3FFC00)
SYN_PARAMS_pk_mon_recip = INV_RESET 4195328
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
