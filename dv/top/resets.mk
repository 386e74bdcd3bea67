# Resets in mid-traffic with accesses held through them and in the first cycle after them.
RESETS_DIR := $(TOP_DIR)/resets
RESETS_CI  := registers first_access

ifneq ($(TOP_F),)

$(RESETS_DIR)/%.stamp: dv/top/resets.py dv/top/counters.py dv/top/scenarios.py dv/top/reconfig.py \
    include/rdm_regs.h $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/resets.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# The plan of each case is checked against the harness log, as for the counter cases.
# $(1) case, $(2) build, $(3) build folder
define resets_test_rules
$(RESULTS)/test/resets_$(1)_$(2).result: $(TOP_DIR)/$(3)/build.stamp $(RESETS_DIR)/$(1).stamp FORCE
	@$(CHECK) $$@ test/resets_$(1)_$(2) 600 "TEST PASSED" -- sh -c \
	  'rm -f $(call top_counts,$(3),$(RESETS_DIR)/$(1)_$(2)); \
	   grep -qx ok $(TOP_DIR)/$(3)/build.stamp && grep -qx ok $(RESETS_DIR)/$(1).stamp || exit 1; \
	   dir=$(RESETS_DIR)/$(1)_$(2); rm -f $$$$dir/log.txt; \
	   $(TOP_DIR)/$(3)/obj/Vrdm_top +case=$$$$dir +spacing=$$$$(cat $$$$dir/spacing_$(2).txt) \
	     +ready=50 +seed=$(TOP_SEED) +log=$$$$dir/log.txt $$$$(cat $$$$dir/options.txt) \
	     +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED); harness=$$$$?; \
	   python3 dv/top/counters.py --check $$$$dir --log $$$$dir/log.txt && test $$$$harness -eq 0'
counts_$(RESULTS)/test/resets_$(1)_$(2).result := $(call top_counts,$(3),$(RESETS_DIR)/$(1)_$(2))
endef
$(foreach b,$(BUILDS),$(foreach c,$(RESETS_CI),$(eval $(call resets_test_rules,$(c),$(b),$(call top_variant,$(b),resets_$(c)_$(b))))))

TEST_RESULTS += $(foreach b,$(BUILDS),$(foreach c,$(RESETS_CI),$(RESULTS)/test/resets_$(c)_$(b).result))

# The first-access case again, from a power-up state with two path metrics near their limits
# (dv/top/rdm_top_powerup.sv). It takes the plain build and a log of its own, so that it leaves
# the counts and log of the case itself alone. $(1) build
define resets_powerup_rules
$(RESULTS)/test/resets_powerup_metric_$(1).result: $(TOP_DIR)/$(1)/build.stamp $(RESETS_DIR)/first_access.stamp FORCE
	@$(CHECK) $$@ test/resets_powerup_metric_$(1) 600 "TEST PASSED" -- sh -c \
	  'grep -qx ok $(TOP_DIR)/$(1)/build.stamp && grep -qx ok $(RESETS_DIR)/first_access.stamp || exit 1; \
	   dir=$(RESETS_DIR)/first_access_$(1); log=$$$$dir/log_powerup_metric.txt; rm -f $$$$log; \
	   $(TOP_DIR)/$(1)/obj/Vrdm_top +case=$$$$dir +spacing=$$$$(cat $$$$dir/spacing_$(1).txt) \
	     +ready=50 +seed=$(TOP_SEED) +log=$$$$log $$$$(cat $$$$dir/options.txt) +powerup_metric \
	     +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED); harness=$$$$?; \
	   python3 dv/top/counters.py --check $$$$dir --log $$$$log && test $$$$harness -eq 0'
endef
$(foreach b,$(BUILDS),$(eval $(call resets_powerup_rules,$(b))))

TEST_RESULTS += $(foreach b,$(BUILDS),$(RESULTS)/test/resets_powerup_metric_$(b).result)

endif
