# IHP SG13G2 views for synthesis and layout, from PDK_ROOT

PDK_DIR         = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STDCELL_SLOW    = $(PDK_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
STDCELL_FAST    = $(PDK_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
TECH_LEF        = $(PDK_DIR)/sg13g2_stdcell/lef/sg13g2_tech.lef
STDCELL_LEF     = $(PDK_DIR)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
DONT_USE_CELLS  = sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

# Every macro that the RAM wrappers can choose
SRAM_MACROS     = $(basename $(notdir $(wildcard dv/macros/RM_IHPSG13_*.v)))
SRAM_SLOW_LIBS  = $(foreach m,$(SRAM_MACROS),$(PDK_DIR)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
SRAM_FAST_LIBS  = $(foreach m,$(SRAM_MACROS),$(PDK_DIR)/sg13g2_sram/lib/$(m)_fast_1p32V_m55C.lib)
SRAM_LEFS       = $(foreach m,$(SRAM_MACROS),$(PDK_DIR)/sg13g2_sram/lef/$(m).lef)
STDCELL_VERILOG = $(PDK_DIR)/sg13g2_stdcell/verilog/sg13g2_udp.v $(PDK_DIR)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
