# Reconfiguration and isolation scenarios on rdm_top in each shipped build. A run named
# CASE_seedN runs the case of CASE from another random start state.

RCF_DIR      := $(TOP_DIR)/reconfig
RCF_CI       := reset_traffic reset_traffic_seed2 commit_flush flush_at_park flush_traceback \
                coef_banks stalled_sink ready_full
RCF_CI_large := $(RCF_CI) admission_large
RCF_CI_small := $(RCF_CI) admission_small
RCF_LONG_large :=
RCF_LONG_small :=
rcf_case      = $(firstword $(subst _seed, ,$(1)))
rcf_seed      = $(or $(word 2,$(subst _seed, ,$(1))),$(TOP_SEED))

.PHONY: top-reconfig-long

ifneq ($(TOP_F),)

$(RCF_DIR)/%.stamp: dv/top/reconfig.py dv/top/scenarios.py $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/reconfig.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# $(1) run, $(2) build, $(3) time limit in seconds
define rcf_test_rules
$(RESULTS)/test/reconfig_$(1)_$(2).result: $(TOP_DIR)/$(2)/build.stamp $(RCF_DIR)/$(call rcf_case,$(1)).stamp FORCE
	@$(CHECK) $$@ test/reconfig_$(1)_$(2) $(3) "TEST PASSED" -- sh -c \
	  'rm -f $(TOP_DIR)/$(2)/reconfig_$(1).bursts && \
	   grep -qx ok $(TOP_DIR)/$(2)/build.stamp && grep -qx ok $(RCF_DIR)/$(call rcf_case,$(1)).stamp && \
	   test -s $(RCF_DIR)/$(call rcf_case,$(1))/spacing_$(2).txt && \
	   exec $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$(RCF_DIR)/$(call rcf_case,$(1)) \
	   +dump=$(TOP_DIR)/$(2)/reconfig_$(1).bursts \
	   +spacing=$$$$(cat $(RCF_DIR)/$(call rcf_case,$(1))/spacing_$(2).txt) +ready=50 +seed=$(TOP_SEED) \
	   $$$$(cat $(RCF_DIR)/$(call rcf_case,$(1))/options.txt) \
	   +verilator+rand+reset+2 +verilator+seed+$(call rcf_seed,$(1))'
endef
$(foreach b,$(BUILDS),$(foreach r,$(RCF_CI_$(b)),$(eval $(call rcf_test_rules,$(r),$(b),900))))
$(foreach b,$(BUILDS),$(foreach r,$(RCF_LONG_$(b)),$(eval $(call rcf_test_rules,$(r),$(b),3600))))

TEST_RESULTS += $(foreach b,$(BUILDS),$(foreach r,$(RCF_CI_$(b)),$(RESULTS)/test/reconfig_$(r)_$(b).result))
RCF_LONG_RESULTS := $(foreach b,$(BUILDS),$(foreach r,$(RCF_LONG_$(b)),$(RESULTS)/test/reconfig_$(r)_$(b).result))

top-reconfig-long: $(RCF_LONG_RESULTS)
	@$(SUMMARY) top-reconfig-long $^

else

top-reconfig-long:
	@echo "top-reconfig-long: rtl/top/rdm_top.f is missing"; exit 1

endif
