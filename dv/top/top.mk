# Top-level harness tests: model-generated cases run on rdm_top in each shipped build.

TOP_CASES  ?= single rates reconfig fade
TOP_SEED   ?= 1
TOP_DIR    := $(BUILD)/top
TOP_CHK_F  := $(filter-out $(CHECKERS_F),$(wildcard rtl/*/rdm_*_chk.f))
TOP_CFLAGS := -O2
TOP_MODEL  := $(wildcard dv/model/rdm_model/*.py dv/model/rdm_model/fixed/*.py)

# Scenario runs per build. A case with two runs (NAME_quiet, NAME_busy) is generated once.
SCN_CI         := single_9600 single_4800 single_2400 live_change flush_end \
                  isolation_quiet isolation_busy full_small
SCN_CI_large   := $(SCN_CI)
SCN_CI_small   := $(SCN_CI)
SCN_LONG_large := shapes_long full_large aligned_2400_large mixed_large isolation_large_quiet \
                  isolation_large_busy
SCN_LONG_small := shapes_long
SCN_PAIRS_CI   := isolation
SCN_PAIRS_LONG := isolation_large
SCN_DIR        := $(TOP_DIR)/scenarios
scn_case        = $(patsubst %_quiet,%,$(patsubst %_busy,%,$(1)))

.PHONY: top-long

ifneq ($(TOP_F),)

define top_build_rules
$(TOP_DIR)/$(1)/build.stamp: $(SOURCES) dv/top/harness.cpp
	@mkdir -p $$(@D)
	@if verilator --cc --exe --build --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -O2 -CFLAGS '$(TOP_CFLAGS)' $(VERILATOR_COVERAGE) \
	    -f $(COMMON_F) -f $(CHECKERS_F) -f $(MACRO_F) -f $(TOP_F) $(addprefix -f ,$(TOP_CHK_F)) \
	    $(addprefix -G,$(PARAMS_$(1))) --top-module rdm_top dv/top/harness.cpp \
	    -Mdir $$(@D)/obj -j 4 > $$(@D)/build.log 2>&1; then echo ok > $$@; \
	  else echo "build failed, see $$(@D)/build.log" > $$@; fi
endef
$(foreach b,$(BUILDS),$(eval $(call top_build_rules,$(b))))

$(TOP_DIR)/cases/stamp: $(TOP_MODEL)
	@mkdir -p $(@D)
	@if PYTHONPATH=dv/model python3 -m rdm_model.fixed.vectors top --seed $(TOP_SEED) \
	    --out $(@D) > $(@D)/generate.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/generate.log" > $@; fi

define top_test_rules
$(RESULTS)/test/top_$(1)_$(2).result: $(TOP_DIR)/$(2)/build.stamp $(TOP_DIR)/cases/stamp FORCE
	@$(CHECK) $$@ test/top_$(1)_$(2) 900 "TEST PASSED" -- sh -c \
	  'grep -qx ok $(TOP_DIR)/$(2)/build.stamp && grep -qx ok $(TOP_DIR)/cases/stamp && \
	   exec $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$(TOP_DIR)/cases/$(1) \
	   +spacing=$$$$(cat $(TOP_DIR)/cases/$(1)/spacing.txt | grep -v "^#") +ready=50 +seed=$(TOP_SEED) \
	   +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)'
endef
$(foreach c,$(TOP_CASES),$(foreach b,$(BUILDS),$(eval $(call top_test_rules,$(c),$(b)))))

TEST_RESULTS += $(foreach c,$(TOP_CASES),$(foreach b,$(BUILDS),$(RESULTS)/test/top_$(c)_$(b).result))

# SCENARIOS
# Each case is generated on its own so that make can run the generators in parallel.
$(SCN_DIR)/%.stamp: dv/top/scenarios.py $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/scenarios.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# $(1) run, $(2) build, $(3) time limit in seconds
define scn_test_rules
$(RESULTS)/test/top_$(1)_$(2).result: $(TOP_DIR)/$(2)/build.stamp $(SCN_DIR)/$(call scn_case,$(1)).stamp FORCE
	@$(CHECK) $$@ test/top_$(1)_$(2) $(3) "TEST PASSED" -- sh -c \
	  'rm -f $(TOP_DIR)/$(2)/$(1).bursts && \
	   grep -qx ok $(TOP_DIR)/$(2)/build.stamp && grep -qx ok $(SCN_DIR)/$(call scn_case,$(1)).stamp && \
	   test -s $(SCN_DIR)/$(1)/spacing_$(2).txt && \
	   exec $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$(SCN_DIR)/$(1) +dump=$(TOP_DIR)/$(2)/$(1).bursts \
	   +spacing=$$$$(cat $(SCN_DIR)/$(1)/spacing_$(2).txt) +ready=50 +seed=$(TOP_SEED) \
	   $$$$(cat $(SCN_DIR)/$(1)/options.txt) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)'
endef
$(foreach b,$(BUILDS),$(foreach r,$(SCN_CI_$(b)),$(eval $(call scn_test_rules,$(r),$(b),900))))
$(foreach b,$(BUILDS),$(foreach r,$(SCN_LONG_$(b)),$(eval $(call scn_test_rules,$(r),$(b),3600))))

# The watched channels of a quiet and busy pair must deliver the same bursts in both runs,
# whatever the model expects of them.
define scn_same_rules
$(RESULTS)/test/top_$(1)_same_$(2).result: $(RESULTS)/test/top_$(1)_quiet_$(2).result \
    $(RESULTS)/test/top_$(1)_busy_$(2).result FORCE
	@$(CHECK) $$@ test/top_$(1)_same_$(2) 60 "TEST PASSED" -- python3 dv/top/same_bursts.py \
	  $(TOP_DIR)/$(2)/$(1)_quiet.bursts $(TOP_DIR)/$(2)/$(1)_busy.bursts $(SCN_DIR)/$(1)_busy/watched.txt
endef
$(foreach b,$(BUILDS),$(foreach p,$(filter $(patsubst %_quiet,%,$(SCN_CI_$(b)) $(SCN_LONG_$(b))),$(SCN_PAIRS_CI) $(SCN_PAIRS_LONG)),$(eval $(call scn_same_rules,$(p),$(b)))))

TEST_RESULTS += $(foreach b,$(BUILDS),$(foreach r,$(SCN_CI_$(b)),$(RESULTS)/test/top_$(r)_$(b).result)) \
                $(foreach b,$(BUILDS),$(foreach p,$(filter $(patsubst %_quiet,%,$(SCN_CI_$(b))),$(SCN_PAIRS_CI)),$(RESULTS)/test/top_$(p)_same_$(b).result))
TOP_LONG_RESULTS := $(foreach b,$(BUILDS),$(foreach r,$(SCN_LONG_$(b)),$(RESULTS)/test/top_$(r)_$(b).result)) \
                    $(foreach b,$(BUILDS),$(foreach p,$(filter $(patsubst %_quiet,%,$(SCN_LONG_$(b))),$(SCN_PAIRS_LONG)),$(RESULTS)/test/top_$(p)_same_$(b).result))

top-long: $(TOP_LONG_RESULTS)
	@$(SUMMARY) top-long $^

else

top-long:
	@echo "top-long: rtl/top/rdm_top.f is missing"; exit 1

endif
