COUNTERS_DIR := $(TOP_DIR)/counters
COUNTERS_CI  := reset_values irq traffic drop overrun aligned back_to_back stalled_alarms \
                reset_traffic

ifneq ($(TOP_F),)

$(COUNTERS_DIR)/%.stamp: dv/top/counters.py dv/top/scenarios.py dv/top/reconfig.py include/rdm_regs.h \
    $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/counters.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# The harness logs every access with the irq pin, and the case's plan is checked against the
# log after the harness has compared the bursts and the exact reads. $(1) case, $(2) build
define counters_test_rules
$(RESULTS)/test/counters_$(1)_$(2).result: $(TOP_DIR)/$(2)/build.stamp $(COUNTERS_DIR)/$(1).stamp FORCE
	@$(CHECK) $$@ test/counters_$(1)_$(2) 600 "TEST PASSED" -- sh -c \
	  'grep -qx ok $(TOP_DIR)/$(2)/build.stamp && grep -qx ok $(COUNTERS_DIR)/$(1).stamp || exit 1; \
	   dir=$(COUNTERS_DIR)/$(1)_$(2); rm -f $$$$dir/log.txt; \
	   $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$$$$dir +spacing=$$$$(cat $$$$dir/spacing_$(2).txt) \
	     +ready=50 +seed=$(TOP_SEED) +log=$$$$dir/log.txt $$$$(cat $$$$dir/options.txt) \
	     +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED); harness=$$$$?; \
	   python3 dv/top/counters.py --check $$$$dir --log $$$$dir/log.txt && test $$$$harness -eq 0'
endef
$(foreach b,$(BUILDS),$(foreach c,$(COUNTERS_CI),$(eval $(call counters_test_rules,$(c),$(b)))))

TEST_RESULTS += $(foreach b,$(BUILDS),$(foreach c,$(COUNTERS_CI),$(RESULTS)/test/counters_$(c)_$(b).result))

endif
