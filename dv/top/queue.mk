QUEUE_DIR := $(TOP_DIR)/queue

# Each case holds the mix of one build and runs only there.
QUEUE_CI   := block_small flush_small
QUEUE_LONG := block_large flush_large
queue_build = $(lastword $(subst _, ,$(1)))

.PHONY: top-queue-long

ifneq ($(TOP_F),)

$(QUEUE_DIR)/%.stamp: dv/top/queue.py dv/top/review.py dv/top/scenarios.py $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/queue.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# The harness compares every burst with the model, then the blocks are checked against the
# transmitted bits. $(1) case, $(2) build, $(3) time limit in seconds
define queue_test_rules
$(RESULTS)/test/queue_$(1).result: $(TOP_DIR)/$(2)/build.stamp $(QUEUE_DIR)/$(1).stamp FORCE
	@$(CHECK) $$@ test/queue_$(1) $(3) "TEST PASSED" -- sh -c \
	  'grep -qx ok $(TOP_DIR)/$(2)/build.stamp && grep -qx ok $(QUEUE_DIR)/$(1).stamp && \
	   test -s $(QUEUE_DIR)/$(1)/spacing_$(2).txt || exit 1; \
	   rm -f $(QUEUE_DIR)/$(1)/received.txt; \
	   $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$(QUEUE_DIR)/$(1) \
	     +spacing=$$$$(cat $(QUEUE_DIR)/$(1)/spacing_$(2).txt) +seed=$(TOP_SEED) \
	     $$$$(cat $(QUEUE_DIR)/$(1)/options.txt) +dump=$(QUEUE_DIR)/$(1)/received.txt \
	     +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED); harness=$$$$?; \
	   python3 dv/top/queue.py --check $(QUEUE_DIR)/$(1) \
	     --dump $(QUEUE_DIR)/$(1)/received.txt && test $$$$harness -eq 0'
endef
$(foreach c,$(QUEUE_CI),$(eval $(call queue_test_rules,$(c),$(call queue_build,$(c)),900)))
$(foreach c,$(QUEUE_LONG),$(eval $(call queue_test_rules,$(c),$(call queue_build,$(c)),3600)))

TEST_RESULTS += $(foreach c,$(QUEUE_CI),$(RESULTS)/test/queue_$(c).result)
QUEUE_LONG_RESULTS := $(foreach c,$(QUEUE_LONG),$(RESULTS)/test/queue_$(c).result)

top-queue-long: $(QUEUE_LONG_RESULTS)
	@$(SUMMARY) top-queue-long $^

else

top-queue-long:
	@echo "top-queue-long: rtl/top/rdm_top.f is missing"; exit 1

endif
