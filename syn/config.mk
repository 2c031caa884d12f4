# layout of lpw_top at 16 lanes for asap7, from the synthesized netlist
LPW_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME = lpw_top
export DESIGN_NICKNAME = lpw_top

export VERILOG_FILES = $(addprefix $(LPW_ROOT)/,$(shell grep -v '^\s*//' $(LPW_ROOT)/rtl/lpw.f))
export SDC_FILE = $(LPW_ROOT)/syn/constraints.sdc

# RAM macros, one for each model in rtl/macros
LPW_MACROS = $(basename $(notdir $(wildcard $(LPW_ROOT)/rtl/macros/*.sv $(LPW_ROOT)/rtl/macros/*.v)))
export ADDITIONAL_LEFS = $(LPW_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(LPW_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export HOLD_SLACK_MARGIN = 10
export SKIP_LAST_GASP = 1
