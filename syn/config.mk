# DESIGN
# PNR_UNIT, PNR_TOP and PNR_NETLIST come from the make call in syn/pnr.mk.
export PLATFORM            = ihp-sg13g2
export DESIGN_NICKNAME     = rdm_$(PNR_UNIT)
export DESIGN_NAME         = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(SYN_HOME)/rdm_top.sdc

SYN_HOME := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

# CORNERS
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# SRAM MACROS
# The macros are those that synthesis placed in the netlist.
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = $(sort $(shell grep -o 'RM_IHPSG13_[0-9A-Za-z_]*' $(PNR_NETLIST)))

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 35
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 25 25
export PDN_TCL           = $(SYN_HOME)/pdn.tcl

# HOOKS
# The reset is timed from the clock tree on, and the last step writes the sign-off figures.
export PRE_CTS_TCL          = $(SYN_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/signoff.tcl
