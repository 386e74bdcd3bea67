# Host-driven top-level cases of rdm_ra_top: register rules, counters and interrupt,
# reconfiguration, flushes, isolation, error cases, resets, time sharing and the soak.
# They are written by dv/ra_top/host.py and run by the harness of ra_top.mk. Cases that wait
# on a signal inside the design, or measure SIC time, run on a second harness build with VPI
# access to the design's signals.

RA_HOST_GEN := dv/ra_top/host.py dv/ra_top/cases.py include/rdm_ra_regs.h $(RA_MODEL)

# CI cases and their builds. The small build has one carrier, so cases of several carriers
# run on the large build alone.
RA_HOST_CASES_large := apb_rules counters_irq sic_commit retune commit_inside commit_retune_inside \
                       inject_inside_4800 inject_inside_2400 inject_last inject_back inject_after \
                       inject_idle inject_flush flush_collect flush_sic frame_short header_errors duplicate \
                       sink_stall saturation sub_saturation isolation_base isolation_touch isolation_stall_base isolation_stall_touch \
                       reset_traffic reset_short soak_1
RA_HOST_CASES_large += counter_edges_ports counter_edges_sink
RA_HOST_CASES_small := apb_rules counters_irq sic_commit retune commit_inside commit_retune_inside \
                       inject_inside_4800 inject_inside_2400 inject_last inject_back inject_after \
                       inject_idle inject_flush flush_collect flush_sic frame_short header_errors duplicate \
                       sink_stall saturation sub_saturation reset_traffic reset_short soak_1
RA_HOST_CASES_small += counter_edges_ports counter_edges_sink
RA_HOST_CASES_large += inject_edge_prev inject_edge_same inject_edge_next inject_edge_wait flush_due_before flush_due_same flush_due_after frame_edge_zero
RA_HOST_CASES_small += inject_edge_prev inject_edge_same inject_edge_next inject_edge_wait flush_due_before flush_due_same flush_due_after frame_edge_zero
# Cases on the probe build (large only): flushes timed on the canceller and the decoder, and
# the short worst load, whose frames are timed in SIC.
RA_PROBE_CASES      := flush_can flush_dec worst_load_ci
RA_PROBE_CASES      += counter_edges_control counter_edges_duplicates
# Long cases, outside CI: the worst admitted load, the W4 transition, the dropped frames and the
# soak seeds.
RA_LONG_CASES       := time_sharing worst_load w4_transition dropped_frames
RA_LONG_CASES       += frame_edge_max
RA_SOAK_SEEDS       ?= $(shell seq 2 41)

.PHONY: ra-host ra-long ra-worst-load

define ra_host_case
$(RA_CASE_DIR)/$(1).stamp: $(RA_HOST_GEN)
	@mkdir -p $$(@D)
	@if PYTHONPATH=dv/model python3 dv/ra_top/host.py --out $$(@D)/$(1) --case $(1) \
	    --seed $(RA_SEED) > $$(@D)/$(1).log 2>&1; then echo ok > $$@; \
	  else echo "generation failed, see $$(@D)/$(1).log" > $$@; fi
endef
RA_HOST_ALL := $(sort $(RA_HOST_CASES_large) $(RA_HOST_CASES_small) $(RA_PROBE_CASES) \
                 $(RA_LONG_CASES) $(addprefix soak_,$(RA_SOAK_SEEDS)))
$(foreach c,$(RA_HOST_ALL),$(eval $(call ra_host_case,$(c))))

# The harness built with VPI and public signals, for the probe cases.
$(RA_TOP_DIR)/large_probe/build.stamp: $(SOURCES) dv/ra_top/harness.cpp
	@mkdir -p $(@D)
	@if verilator --cc --exe --build --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -O2 -CFLAGS -O2 -CFLAGS -DRA_PROBE --vpi \
	    --public-flat-rw -f $(COMMON_F) -f $(CHECKERS_F) -f $(MACRO_F) -f rtl/rdm_ra_large.f \
	    $(addprefix -f ,$(RA_CHK_F)) $(addprefix -G,$(RA_PARAMS_large)) --top-module rdm_ra_top \
	    dv/ra_top/harness.cpp -Mdir $(@D)/obj -j 4 > $(@D)/build.log 2>&1; then echo ok > $@; \
	  else echo "build failed, see $(@D)/build.log" > $@; fi

# $(1) case, $(2) harness build folder, $(3) time limit in seconds, $(4) the folder of an
# instrumented harness that takes the run instead
define ra_host_run
$(call ra_host_run_in,$(1),$(2),$(3),$(or $(4),$(2)))
endef
define ra_host_run_in
$(RESULTS)/test/ra_top_$(1)_$(2).result: $(RA_TOP_DIR)/$(4)/build.stamp $(RA_CASE_DIR)/$(1).stamp FORCE
	@$(CHECK) $$@ test/ra_top_$(1)_$(2) $(3) "TEST PASSED" -- sh -c \
	  'cat $(RA_TOP_DIR)/$(4)/build.stamp $(RA_CASE_DIR)/$(1).log; rm -f $(call ra_counts,$(4),$(1)); \
	   mkdir -p $(RA_TOP_DIR)/$(2); \
	   grep -qx ok $(RA_TOP_DIR)/$(4)/build.stamp && grep -qx ok $(RA_CASE_DIR)/$(1).stamp && \
	   exec $(RA_TOP_DIR)/$(4)/obj/Vrdm_ra_top +case=$(RA_CASE_DIR)/$(1) \
	   +spacing=$$$$(cat $(RA_CASE_DIR)/$(1)/spacing_$(firstword $(subst _, ,$(2))).txt) \
	   +apb=apb_$(firstword $(subst _, ,$(2))).txt +ready=50 +seed=$(RA_SEED) \
	   +dump=$(RA_TOP_DIR)/$(2)/$(1).packets $$$$(cat $(RA_CASE_DIR)/$(1)/options.txt) \
	   $$$$(cat $(RA_CASE_DIR)/$(1)/options_$(firstword $(subst _, ,$(2))).txt 2>/dev/null) \
	   +verilator+rand+reset+2 +verilator+seed+$(RA_SEED)'
counts_$(RESULTS)/test/ra_top_$(1)_$(2).result := $(call ra_counts,$(4),$(1))
endef
$(foreach b,$(RA_BUILDS),$(foreach c,$(RA_HOST_CASES_$(b)),$(eval $(call ra_host_run,$(c),$(b),900,$(call ra_variant,$(b),ra_top_$(c)_$(b))))))
$(foreach c,$(RA_PROBE_CASES),$(eval $(call ra_host_run,$(c),large_probe,900)))
$(foreach c,time_sharing dropped_frames,$(eval $(call ra_host_run,$(c),large_probe,3600)))
$(eval $(call ra_host_run,worst_load,large_probe,7200))
$(eval $(call ra_host_run,w4_transition,large,3600))
$(eval $(call ra_host_run,frame_edge_max,large,7200))
$(foreach s,$(RA_SOAK_SEEDS),$(foreach b,$(RA_BUILDS),$(eval $(call ra_host_run,soak_$(s),$(b),3600))))

# Isolation: carrier 0 delivers the same packets with and without host activity on the others,
# with a live sink and with a stalled one.
define ra_same_rules
$(RESULTS)/test/ra_top_$(1)same_large.result: $(RESULTS)/test/ra_top_$(1)base_large.result \
    $(RESULTS)/test/ra_top_$(1)touch_large.result FORCE
	@$$(CHECK) $$@ test/ra_top_$(1)same_large 60 "TEST PASSED" -- python3 dv/ra_top/same_packets.py \
	  $(RA_TOP_DIR)/large/$(1)base.packets $(RA_TOP_DIR)/large/$(1)touch.packets \
	  $(RA_CASE_DIR)/$(1)touch/watched.txt
endef
$(foreach v,isolation_ isolation_stall_,$(eval $(call ra_same_rules,$(v))))

RA_HOST_RESULTS := $(foreach b,$(RA_BUILDS),$(foreach c,$(RA_HOST_CASES_$(b)),$(RESULTS)/test/ra_top_$(c)_$(b).result)) \
                   $(foreach c,$(RA_PROBE_CASES),$(RESULTS)/test/ra_top_$(c)_large_probe.result) \
                   $(RESULTS)/test/ra_top_isolation_same_large.result \
                   $(RESULTS)/test/ra_top_isolation_stall_same_large.result
RA_WORST_RESULTS := $(RESULTS)/test/ra_top_worst_load_large_probe.result
RA_LONG_RESULTS := $(foreach c,time_sharing worst_load dropped_frames,$(RESULTS)/test/ra_top_$(c)_large_probe.result) \
                   $(RESULTS)/test/ra_top_w4_transition_large.result \
                   $(foreach s,$(RA_SOAK_SEEDS),$(foreach b,$(RA_BUILDS),$(RESULTS)/test/ra_top_soak_$(s)_$(b).result))
RA_LONG_RESULTS += $(RESULTS)/test/ra_top_frame_edge_max_large.result
TEST_RESULTS += $(RA_HOST_RESULTS)

ra-host: $(RA_HOST_RESULTS)
	@$(SUMMARY) ra-host $^

ra-long: $(RA_LONG_RESULTS)
	@$(SUMMARY) ra-long $^

ra-worst-load: $(RA_WORST_RESULTS)
	@$(SUMMARY) ra-worst-load $^
