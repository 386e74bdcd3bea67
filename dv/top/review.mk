REVIEW_DIR := $(TOP_DIR)/review

# RUNS PER BUILD

REVIEW_CI_large   := constant_run weak_after_strong weak_after_strong_close \
                     weak_after_strong_close_36 slow_sink level_m40 level_m30 level_m20 level_m10 \
                     level_m3 post_window fade_preamble fade_sync no_postamble lost_burst \
                     adjacent_2400 adjacent_4800 adjacent_9600 adjacent_mixed doppler_2400 \
                     doppler_4800 doppler_9600
REVIEW_CI_small   := weak_after_strong level_m40 level_m3 post_window fade_preamble fade_sync \
                     no_postamble lost_burst doppler_2400 doppler_4800 doppler_9600 constant_run \
                     adjacent_2400 adjacent_4800 adjacent_9600 adjacent_mixed
REVIEW_LONG_large :=
REVIEW_LONG_small := weak_after_strong_close weak_after_strong_close_36 slow_sink level_m30 \
                     level_m20 level_m10 full_bursts

.PHONY: top-review-long

ifneq ($(TOP_F),)

$(REVIEW_DIR)/%.stamp: dv/top/review.py dv/top/scenarios.py $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/review.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# The received bursts are also checked against the transmitted bits, after the harness has
# compared them with the model. $(1) case, $(2) build, $(3) time limit in seconds, $(4) build folder
define review_test_rules
$(RESULTS)/test/review_$(1)_$(2).result: $(TOP_DIR)/$(4)/build.stamp $(REVIEW_DIR)/$(1).stamp FORCE
	@$(CHECK) $$@ test/review_$(1)_$(2) $(3) "TEST PASSED" -- sh -c \
	  'rm -f $(REVIEW_DIR)/$(1)/received_$(2).txt $(call top_counts,$(4),$(REVIEW_DIR)/$(1)); \
	   grep -qx ok $(TOP_DIR)/$(4)/build.stamp && grep -qx ok $(REVIEW_DIR)/$(1).stamp && \
	   test -s $(REVIEW_DIR)/$(1)/spacing_$(2).txt || exit 1; \
	   $(TOP_DIR)/$(4)/obj/Vrdm_top +case=$(REVIEW_DIR)/$(1) \
	     +spacing=$$$$(cat $(REVIEW_DIR)/$(1)/spacing_$(2).txt) +seed=$(TOP_SEED) \
	     $$$$(cat $(REVIEW_DIR)/$(1)/options.txt) +dump=$(REVIEW_DIR)/$(1)/received_$(2).txt \
	     +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED); harness=$$$$?; \
	   python3 dv/top/review.py --check $(REVIEW_DIR)/$(1) \
	     --dump $(REVIEW_DIR)/$(1)/received_$(2).txt && test $$$$harness -eq 0'
counts_$(RESULTS)/test/review_$(1)_$(2).result := $(call top_counts,$(4),$(REVIEW_DIR)/$(1))
endef
$(foreach b,$(BUILDS),$(foreach c,$(REVIEW_CI_$(b)),$(eval $(call review_test_rules,$(c),$(b),900,$(call top_variant,$(b),review_$(c)_$(b))))))
$(foreach b,$(BUILDS),$(foreach c,$(REVIEW_LONG_$(b)),$(eval $(call review_test_rules,$(c),$(b),3600,$(b)))))

TEST_RESULTS += $(foreach b,$(BUILDS),$(foreach c,$(REVIEW_CI_$(b)),$(RESULTS)/test/review_$(c)_$(b).result))
REVIEW_LONG_RESULTS := $(foreach b,$(BUILDS),$(foreach c,$(REVIEW_LONG_$(b)),$(RESULTS)/test/review_$(c)_$(b).result))

top-review-long: $(REVIEW_LONG_RESULTS)
	@$(SUMMARY) top-review-long $^

else

top-review-long:
	@echo "top-review-long: rtl/top/rdm_top.f is missing"; exit 1

endif
