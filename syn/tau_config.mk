# layout of lpw_tau_top for asap7 at the size of its synthesized netlist,
# with the settings of lpw_top's layout
TAU_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME = lpw_tau_top
export DESIGN_NICKNAME = lpw_tau_top

export VERILOG_FILES = $(addprefix $(TAU_ROOT)/,$(shell grep -v '^\s*//' $(TAU_ROOT)/rtl/lpw_tau.f))
export SDC_FILE = $(TAU_ROOT)/syn/constraints.sdc

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export HOLD_SLACK_MARGIN = 10
export SKIP_LAST_GASP = 1
