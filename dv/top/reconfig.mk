# Reconfiguration and isolation scenarios on rdm_top in each shipped build. A run named
# RUN_seedN starts from another random state. A case with two runs (CASE_quiet, CASE_busy)
# is generated once, and its watched channels must deliver the same bursts in both.

RCF_DIR        := $(TOP_DIR)/reconfig
RCF_CI         := reset_traffic reset_traffic_seed2 commit_flush flush_at_park \
                  refused_flush_at_park flush_all commit_edges flush_traceback coef_banks \
                  stalled_sink stalled_flush ready_full isolation_near_quiet isolation_near_busy \
                  rate_change_quiet rate_change_busy bank_reuse_quiet bank_reuse_busy
RCF_CI_large   := $(RCF_CI) admission_large
RCF_CI_small   := $(RCF_CI) admission_small
RCF_LONG_large := ready_full_large
RCF_LONG_small :=
RCF_PAIRS      := isolation_near rate_change bank_reuse
rcf_run         = $(firstword $(subst _seed, ,$(1)))
rcf_seed        = $(or $(word 2,$(subst _seed, ,$(1))),$(TOP_SEED))
rcf_case        = $(patsubst %_quiet,%,$(patsubst %_busy,%,$(call rcf_run,$(1))))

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
	   test -s $(RCF_DIR)/$(call rcf_run,$(1))/spacing_$(2).txt && \
	   exec $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$(RCF_DIR)/$(call rcf_run,$(1)) \
	   +dump=$(TOP_DIR)/$(2)/reconfig_$(1).bursts \
	   +spacing=$$$$(cat $(RCF_DIR)/$(call rcf_run,$(1))/spacing_$(2).txt) +ready=50 +seed=$(TOP_SEED) \
	   $$$$(cat $(RCF_DIR)/$(call rcf_run,$(1))/options.txt) \
	   +verilator+rand+reset+2 +verilator+seed+$(call rcf_seed,$(1))'
endef
$(foreach b,$(BUILDS),$(foreach r,$(RCF_CI_$(b)),$(eval $(call rcf_test_rules,$(r),$(b),900))))
$(foreach b,$(BUILDS),$(foreach r,$(RCF_LONG_$(b)),$(eval $(call rcf_test_rules,$(r),$(b),3600))))

define rcf_same_rules
$(RESULTS)/test/reconfig_$(1)_same_$(2).result: $(RESULTS)/test/reconfig_$(1)_quiet_$(2).result \
    $(RESULTS)/test/reconfig_$(1)_busy_$(2).result FORCE
	@$(CHECK) $$@ test/reconfig_$(1)_same_$(2) 60 "TEST PASSED" -- python3 dv/top/same_bursts.py \
	  $(TOP_DIR)/$(2)/reconfig_$(1)_quiet.bursts $(TOP_DIR)/$(2)/reconfig_$(1)_busy.bursts \
	  $(RCF_DIR)/$(1)_busy/watched.txt
endef
$(foreach b,$(BUILDS),$(foreach p,$(RCF_PAIRS),$(eval $(call rcf_same_rules,$(p),$(b)))))

rcf_pairs_of = $(filter $(patsubst %_quiet,%,$(1)),$(RCF_PAIRS))
TEST_RESULTS += $(foreach b,$(BUILDS),$(foreach r,$(RCF_CI_$(b)),$(RESULTS)/test/reconfig_$(r)_$(b).result)) \
                $(foreach b,$(BUILDS),$(foreach p,$(call rcf_pairs_of,$(RCF_CI_$(b))),$(RESULTS)/test/reconfig_$(p)_same_$(b).result))
RCF_LONG_RESULTS := $(foreach b,$(BUILDS),$(foreach r,$(RCF_LONG_$(b)),$(RESULTS)/test/reconfig_$(r)_$(b).result)) \
                    $(foreach b,$(BUILDS),$(foreach p,$(call rcf_pairs_of,$(RCF_LONG_$(b))),$(RESULTS)/test/reconfig_$(p)_same_$(b).result))

top-reconfig-long: $(RCF_LONG_RESULTS)
	@$(SUMMARY) top-reconfig-long $^

else

top-reconfig-long:
	@echo "top-reconfig-long: rtl/top/rdm_top.f is missing"; exit 1

endif
