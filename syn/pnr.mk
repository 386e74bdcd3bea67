# LAYOUT, EQUIVALENCE AND GATE-LEVEL SIGN-OFF
# The large build is over 40,000 cells, so it is laid out unit by unit, each behind a wrapper in
# syn/wrap/ with flat ports. The channelizer and the control unit are still over 40,000 cells at
# 48 channels. Control is laid out at the small build, and the channelizer at 32 channels, because
# at 8 its RAMs fall under the macro size and become flops, which makes it larger than at 48.
#
# The random-access units are laid out at that block's large build (four carriers). The reused
# channelizer, decoder and output stage differ there from the demodulator's layouts, so they are
# laid out again under their own names (ra_chan, ra_dec, ra_out) at four channels with the
# demodulator's wrappers. ra_chan has 45,891 cells at four channels and stays there, because at one
# channel its delay line falls under the macro size and it grows to 70,658 cells. ra_fbuf holds 64
# two-port 1024x32 macros at four carriers.
#
# The detector and the canceller have no size parameter and are over 40,000 cells, so each is laid
# out by its sub-modules (the PARTS lists). Their parents, ra_det and ra_can, and the regenerator
# around its rotator are synthesized with the listed sub-modules as black boxes, and only their
# own logic is laid out. The whole units are still synthesized alone for their figures
# (pnr-synth-ra_det_whole, pnr-synth-ra_can_whole), and not laid out.

PNR_UNITS      ?= ddet dec frm tim pwr out chan ctrl
PNR_RA_UNITS   ?= ra_fcol ra_fbuf ra_seq ra_det ra_dem ra_acc ra_can ra_ctrl ra_chan ra_dec ra_out \
                  $(PNR_RA_DET_PARTS) $(PNR_RA_CAN_PARTS)
PNR_ALL_UNITS   = $(PNR_UNITS) $(PNR_RA_UNITS)
PNR_DIR        := $(BUILD)/pnr
PNR_CORES      ?= 2
PNR_TARGET     ?= finish
PNR_EQ_TIMEOUT ?= 7200
pnr_flow_results = ./results/ihp-sg13g2/rdm_$(1)/base
SIGNOFF_SDC := syn/rdm_top.sdc

# Sub-modules of the detector and the canceller, and the black boxes of each parent
PNR_RA_DET_PARTS       := ra_det_mf ra_det_corr ra_det_pick ra_det_fine
PNR_RA_CAN_PARTS       := ra_can_sym ra_front ra_can_est ra_can_track ra_can_regen ra_can_rot
PNR_WHOLE_UNITS        := ra_det_whole ra_can_whole
pnr_boxes_ra_det       := rdm_ra_det_mf rdm_ra_det_corr rdm_ra_det_pick rdm_ra_det_fine
pnr_boxes_ra_can       := rdm_ra_can_sym rdm_ra_front rdm_ra_can_est rdm_ra_can_track rdm_ra_can_regen
pnr_boxes_ra_can_regen := rdm_ra_can_rot

# The canceller's parent has 2,932 ports for 2,306 cells, so its die is set by the pins: at the
# common utilization its edges hold under half of them.
pnr_flow_ra_can := CORE_UTILIZATION=5

# Parameters of each unit. A unit with no entry takes the large build's channel count.
pnr_params_chan := NUM_CH=32
pnr_params_ctrl := $(PARAMS_small)
pnr_params_out  := $(filter NUM_CH=% POOL_WORDS=%,$(PARAMS_large))
pnr_ra_car      := $(filter NUM_CAR=%,$(RA_PARAMS_large))
pnr_ra_ch       := $(patsubst NUM_CAR=%,NUM_CH=%,$(pnr_ra_car))
pnr_params_ra_fcol := $(pnr_ra_car)
pnr_params_ra_fbuf := $(pnr_ra_car)
pnr_params_ra_seq  := $(pnr_ra_car)
pnr_params_ra_det  :=
pnr_params_ra_dem  :=
pnr_params_ra_acc  := $(pnr_ra_car)
pnr_params_ra_can  :=
$(foreach p,$(PNR_RA_DET_PARTS) $(PNR_RA_CAN_PARTS) $(PNR_WHOLE_UNITS),$(eval pnr_params_$(p) :=))
pnr_params_ra_ctrl := $(RA_PARAMS_large)
pnr_params_ra_chan := $(pnr_ra_ch)
pnr_params_ra_dec  := $(pnr_ra_ch)
pnr_params_ra_out  := $(pnr_ra_ch) $(filter POOL_WORDS=%,$(RA_PARAMS_large))
pnr_params       = $(if $(filter undefined,$(origin pnr_params_$(1))),$(filter NUM_CH=%,$(PARAMS_large)),$(pnr_params_$(1)))

# Wrapper and RTL of each unit. A random-access unit also reads that block's package and the
# modules it shares with other units.
PNR_RA_SHARED := rtl/common/rdm_ra_common.f rtl/chan/rdm_chan_cordic.sv rtl/ddet/rdm_ddet_cordic.sv \
                 rtl/ddet/rdm_ddet_limit.sv
pnr_top_ra_chan := rdm_chan_wrap
pnr_top_ra_dec  := rdm_dec_wrap
pnr_top_ra_out  := rdm_out_wrap
pnr_rtl_ra_chan := $(call unit_f,chan)
pnr_rtl_ra_dec  := $(call unit_f,dec)
pnr_rtl_ra_out  := $(call unit_f,out)
pnr_rtl_ra_can  := $(PNR_RA_SHARED) rtl/ra_dem/rdm_ra_front.sv $(call unit_f,ra_can)
$(foreach p,$(PNR_RA_DET_PARTS),$(eval pnr_rtl_$(p) := $(PNR_RA_SHARED) $(call unit_f,ra_det)))
$(foreach p,$(PNR_RA_CAN_PARTS),$(eval pnr_rtl_$(p) := $(pnr_rtl_ra_can)))
pnr_top_ra_det_whole := rdm_ra_det_wrap
pnr_top_ra_can_whole := rdm_ra_can_wrap
pnr_rtl_ra_det_whole := $(PNR_RA_SHARED) $(call unit_f,ra_det)
pnr_rtl_ra_can_whole := $(pnr_rtl_ra_can)
pnr_top          = $(or $(pnr_top_$(1)),rdm_$(1)_wrap)
pnr_rtl          = $(or $(pnr_rtl_$(1)),$(if $(filter ra_%,$(1)),$(PNR_RA_SHARED)) $(call unit_f,$(1)))
pnr_sources      = $(COMMON_F) $(call pnr_rtl,$(1)) syn/wrap/$(call pnr_top,$(1)).sv
pnr_source_args  = $(foreach s,$(call pnr_sources,$(1)),$(if $(filter %.f,$(s)),-f $(s),$(s)))
pnr_netlist      = $(PNR_DIR)/$(1)/synth/$(call pnr_top,$(1)).v
pnr_results      = $(PNR_DIR)/$(1)/flow/$(call pnr_flow_results,$(1))

# A parent whose sub-modules are laid out on their own is synthesized with them as black boxes,
# whose pins then become its ports (syn/evert.tcl). The proof of its layout turns them into ports
# in the reference in the same way.
# $(1) top, $(2) black boxes, $(3) netlist, $(4) their ports, $(5) output
pnr_evert = EVERT_TOP='$(1)' EVERT_CELLS='$(2)' EVERT_IN='$(3)' EVERT_BOXES='$(4)' EVERT_OUT='$(5)' \
            EVERT_LIBS='$(STDCELL_SLOW) $(SRAM_SLOW_LIBS)' EVERT_CLOCK=clk yosys -q -c syn/evert.tcl

# Worst setup slack in ns that the synthesis of each unit must reach, 0 unless given here.
# rdm_pwr and rdm_out miss the clock in unit synthesis from a unit input, although their layouts
# meet it. Each is held at its listed figure until its RTL is mended.
pnr_synth_bound_pwr := -2.10
pnr_synth_bound_out := -0.31
pnr_synth_check = python3 syn/check_pnr.py --synth $(PNR_DIR) \
                  $(foreach u,$(1),$(u)=$(or $(pnr_synth_bound_$(u)),0))

.PHONY: pnr pnr-synth pnr-synth-check pnr-layout pnr-check pnr-eq

# A unit whose layout stops is reported by the checks, which find its figures missing.
pnr:
	@$(MAKE) --no-print-directory -k pnr-layout || true
	@$(MAKE) --no-print-directory -k pnr-synth-check pnr-check pnr-eq

define pnr_rules
# Synthesis of the unit
$(call pnr_netlist,$(1)): $(SOURCES) syn/wrap/$(call pnr_top,$(1)).sv $(SIGNOFF_SDC) tools/synth.tcl \
                         $(if $(pnr_boxes_$(1)),syn/evert.tcl)
	@mkdir -p $$(@D)
	@$(call synth_run,$(call pnr_top,$(1)),$(call pnr_params,$(1)),$(call pnr_sources,$(1)),$(SIGNOFF_SDC),$$(@D),$(pnr_boxes_$(1))) \
	  > $$(@D)/synth.log 2>&1 || { tail -20 $$(@D)/synth.log; exit 1; }
$(if $(pnr_boxes_$(1)),	@mv $$@ $$(@D)/boxed.v
	@$(call pnr_evert,$(call pnr_top,$(1)),$(pnr_boxes_$(1)),$$(@D)/boxed.v,$$(@D)/reference.v.boxes,$$@) \
	  > $$(@D)/evert.log 2>&1 || { tail -20 $$(@D)/evert.log; exit 1; })

# Layout from the synthesized netlist. The flow is given the netlist as its synthesis result, and
# -o keeps it from running its own synthesis again. Because -o also hides a newer netlist from the
# later steps, a new netlist starts from an empty flow folder. The flow's own make runs with -j1,
# because its floorplan steps stop on a missing rule when a parallel make hands it job slots.
$(PNR_DIR)/$(1)/layout.done: $(call pnr_netlist,$(1)) syn/config.mk syn/pdn.tcl \
                             syn/reset_timing.tcl syn/signoff.tcl
	@rm -rf $(PNR_DIR)/$(1)/flow
	@mkdir -p $(call pnr_results,$(1))
	@cp $$< $(call pnr_results,$(1))/1_2_yosys.v
	@cp $(SIGNOFF_SDC) $(call pnr_results,$(1))/1_2_yosys.sdc
	@$(MAKE) -j1 -C $(PNR_DIR)/$(1)/flow -f $(FLOW_HOME)/Makefile \
	  -o $(call pnr_flow_results,$(1))/1_2_yosys.v -o $(call pnr_flow_results,$(1))/1_2_yosys.sdc \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=. PNR_UNIT=$(1) PNR_TOP=$(call pnr_top,$(1)) \
	  PNR_NETLIST=$(abspath $$<) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(pnr_flow_$(1)) $(PNR_TARGET) \
	  > $(PNR_DIR)/$(1)/layout.log 2>&1 || { tail -30 $(PNR_DIR)/$(1)/layout.log; exit 1; }
	@touch $$@

# Equivalence of the routed netlist with the RTL
$(RESULTS)/pnr/$(1).eq.result: FORCE
	@$(CHECK) $$@ pnr/$(1)/equivalence $(PNR_EQ_TIMEOUT) "" -- $(call eq_run,$(PNR_DIR)/$(1)/eq,$(call pnr_top,$(1)),\
	  $(call pnr_results,$(1))/6_final.v,$(PNR_DIR)/$(1)/synth/stages,$(call pnr_params,$(1)),\
	  $(STDCELL_SLOW) $(SRAM_SLOW_LIBS),$(call pnr_source_args,$(1)),$(pnr_boxes_$(1)))

.PHONY: pnr-synth-$(1)
pnr-synth-$(1): $(call pnr_netlist,$(1))
	@$(call pnr_synth_check,$(1))

pnr-layout-$(1): $(PNR_DIR)/$(1)/layout.done
endef
$(foreach u,$(PNR_ALL_UNITS) $(PNR_WHOLE_UNITS),$(eval $(call pnr_rules,$(u))))

pnr-synth: $(foreach u,$(PNR_ALL_UNITS),$(call pnr_netlist,$(u)))
	@$(call pnr_synth_check,$(PNR_ALL_UNITS))

pnr-synth-check:
	@$(call pnr_synth_check,$(PNR_ALL_UNITS))

pnr-layout: $(foreach u,$(PNR_ALL_UNITS),$(PNR_DIR)/$(u)/layout.done)

pnr-check:
	@python3 syn/check_pnr.py $(PNR_DIR) $(PNR_ALL_UNITS)

pnr-eq: $(foreach u,$(PNR_ALL_UNITS),$(RESULTS)/pnr/$(u).eq.result)
	@$(SUMMARY) pnr-eq $^

# GATE-LEVEL TESTS
# The small build is synthesized whole. The top-level harness runs it on one case with cell models
# built from the Liberty functions, and the simulator starts it from x with the kit's cell models.
GATE_DIR    := $(BUILD)/gate
GATE_CASE   ?= single
GATE_PARAMS := $(PARAMS_small)

.PHONY: gate
gate: $(RESULTS)/gate/top_$(GATE_CASE).result $(RESULTS)/gate/reset_x.result
	@$(SUMMARY) gate $^

$(GATE_DIR)/synth/rdm_top.v: $(SOURCES) $(SIGNOFF_SDC) tools/synth.tcl
	@mkdir -p $(@D)
	@$(call synth_run,rdm_top,$(GATE_PARAMS),$(COMMON_F) $(TOP_F),$(SIGNOFF_SDC),$(@D)) \
	  > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }

$(GATE_DIR)/cells.v: syn/pdk.mk
	@mkdir -p $(@D)
	@yosys -q -p 'read_liberty -ignore_miss_func $(STDCELL_SLOW); write_verilog -noattr $@'

$(GATE_DIR)/build.stamp: $(GATE_DIR)/synth/rdm_top.v $(GATE_DIR)/cells.v dv/top/harness.cpp
	@rm -rf $(GATE_DIR)/obj
	@if $(call gate_build_run,--cc --exe --build --timing -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -O1 $(GATE_DIR)/cells.v -f $(MACRO_F) $< \
	    --top-module rdm_top dv/top/harness.cpp -Mdir $(GATE_DIR)/obj -j 2) \
	    > $(GATE_DIR)/build.log 2>&1; then echo ok > $@; \
	  else echo "build failed, see $(GATE_DIR)/build.log" > $@; fi

$(RESULTS)/gate/top_$(GATE_CASE).result: $(GATE_DIR)/build.stamp $(TOP_DIR)/cases/stamp FORCE
	@$(CHECK) $@ gate/top_$(GATE_CASE) 3600 "TEST PASSED" -- sh -c \
	  'grep -qx ok $(GATE_DIR)/build.stamp && grep -qx ok $(TOP_DIR)/cases/stamp && \
	   exec $(GATE_DIR)/obj/Vrdm_top +case=$(TOP_DIR)/cases/$(GATE_CASE) \
	   +spacing=$$(grep -v "^#" $(TOP_DIR)/cases/$(GATE_CASE)/spacing.txt) +ready=50 +seed=$(TOP_SEED) \
	   +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)'

$(RESULTS)/gate/reset_x.result: $(GATE_DIR)/synth/rdm_top.v FORCE
	@$(CHECK) $@ gate/reset_x 1800 "TEST PASSED" -- \
	  $(call gate_sim_run,$(STDCELL_VERILOG) -f $(MACRO_F) $< dv/gate/tb_gate_reset.sv,tb_gate_reset)

# The random-access demodulator's small build, synthesized whole, runs one case of its top-level
# harness and starts from x in the simulator, as the demodulator's does above.
GATE_RA_DIR    := $(BUILD)/gate_ra
GATE_RA_CASE   ?= lone_9600
GATE_RA_PARAMS := $(RA_PARAMS_small)

.PHONY: gate-ra
gate-ra: $(RESULTS)/gate_ra/top_$(GATE_RA_CASE).result $(RESULTS)/gate_ra/reset_x.result
	@$(SUMMARY) gate-ra $^

$(GATE_RA_DIR)/synth/rdm_ra_top.v: $(SOURCES) $(SIGNOFF_SDC) tools/synth.tcl
	@mkdir -p $(@D)
	@$(call synth_run,rdm_ra_top,$(GATE_RA_PARAMS),$(COMMON_F) $(RA_TOP_F),$(SIGNOFF_SDC),$(@D)) \
	  > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }

$(GATE_RA_DIR)/build.stamp: $(GATE_RA_DIR)/synth/rdm_ra_top.v $(GATE_DIR)/cells.v dv/ra_top/harness.cpp
	@rm -rf $(GATE_RA_DIR)/obj
	@if $(call gate_build_run,--cc --exe --build --timing -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -O1 $(GATE_DIR)/cells.v -f $(MACRO_F) $< \
	    --top-module rdm_ra_top dv/ra_top/harness.cpp -Mdir $(GATE_RA_DIR)/obj -j 2) \
	    > $(GATE_RA_DIR)/build.log 2>&1; then echo ok > $@; \
	  else echo "build failed, see $(GATE_RA_DIR)/build.log" > $@; fi

$(RESULTS)/gate_ra/top_$(GATE_RA_CASE).result: $(GATE_RA_DIR)/build.stamp $(RA_CASE_DIR)/$(GATE_RA_CASE).stamp FORCE
	@$(CHECK) $@ gate_ra/top_$(GATE_RA_CASE) 7200 "TEST PASSED" -- sh -c \
	  'grep -qx ok $(GATE_RA_DIR)/build.stamp && grep -qx ok $(RA_CASE_DIR)/$(GATE_RA_CASE).stamp && \
	   exec $(GATE_RA_DIR)/obj/Vrdm_ra_top +case=$(RA_CASE_DIR)/$(GATE_RA_CASE) \
	   +spacing=$$(cat $(RA_CASE_DIR)/$(GATE_RA_CASE)/spacing_small.txt) +apb=apb_small.txt +ready=50 \
	   +seed=$(RA_SEED) $$(cat $(RA_CASE_DIR)/$(GATE_RA_CASE)/options.txt) \
	   +verilator+rand+reset+2 +verilator+seed+$(RA_SEED)'

$(RESULTS)/gate_ra/reset_x.result: $(GATE_RA_DIR)/synth/rdm_ra_top.v FORCE
	@$(CHECK) $@ gate_ra/reset_x 1800 "TEST PASSED" -- \
	  $(call gate_sim_run,$(STDCELL_VERILOG) -f $(MACRO_F) $< dv/gate/tb_gate_ra_reset.sv,tb_gate_ra_reset)
