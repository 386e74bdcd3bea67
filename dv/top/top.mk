# Top-level harness tests: model-generated cases run on rdm_top in each shipped build.

TOP_CASES  ?= single rates reconfig fade
TOP_SEED   ?= 1
TOP_DIR    := $(BUILD)/top
TOP_CHK_F  := $(filter-out $(CHECKERS_F) rtl/ra_%,$(wildcard rtl/*/rdm_*_chk.f))
TOP_CFLAGS := -O2
TOP_MODEL  := $(wildcard dv/model/rdm_model/*.py dv/model/rdm_model/fixed/*.py)
TOP_DV_SV  := dv/top/rdm_top_powerup.sv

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

# BUILDS
# Each shipped build has a plain build in $(TOP_DIR)/BUILD and, with COVERAGE, an instrumented one
# in $(TOP_DIR)/BUILD_cov that runs the coverage set (COV_TOP_RUNS) of CI. Its runs write their
# counts beside it when the model finishes. The instrumented build optimizes only the code that
# runs every cycle and the simulator's library, because at -O2 for all code the coverage set-up
# of the large build alone took over 20 minutes to compile.
TOP_OPTIONS       := --cc --exe --build --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique -O2
TOP_OPTIONS_plain := $(TOP_OPTIONS) -CFLAGS '$(TOP_CFLAGS)'
TOP_OPTIONS_cov   := $(TOP_OPTIONS) -CFLAGS -g0 -MAKEFLAGS 'OPT_FAST=-O2 OPT_GLOBAL=-O2' $(COV_FLAGS) \
                     dv/coverage/rdm_cov_dump.sv dv/coverage/rdm_cov_dump.cpp

# $(1) folder, $(2) plain or cov, $(3) build
define top_build_rules
$(TOP_DIR)/$(1)/options.txt: FORCE
	@$$(call options_file,$(TOP_OPTIONS_$(2)))

$(TOP_DIR)/$(1)/build.stamp: $(SOURCES) dv/top/harness.cpp $(TOP_DV_SV) \
    $(if $(filter cov,$(2)),$(wildcard dv/coverage/rdm_cov_dump.*)) $(TOP_DIR)/$(1)/options.txt
	@mkdir -p $$(@D)
	@if verilator $(TOP_OPTIONS_$(2)) \
	    -f $(COMMON_F) -f $(CHECKERS_F) -f $(MACRO_F) -f $(TOP_F) $(addprefix -f ,$(TOP_CHK_F)) \
	    $(TOP_DV_SV) $(addprefix -G,$(PARAMS_$(3))) --top-module rdm_top dv/top/harness.cpp \
	    -Mdir $$(@D)/obj -j 4 > $$(@D)/build.log 2>&1; then echo ok > $$@; \
	  else echo "build failed, see $$(@D)/build.log" > $$@; fi
endef
$(foreach b,$(BUILDS),$(eval $(call top_build_rules,$(b),plain,$(b))))
$(if $(COVERAGE),$(foreach b,$(BUILDS),$(eval $(call top_build_rules,$(b)_cov,cov,$(b)))))

# Folder of the build that a CI run takes: $(1) build, $(2) result name
top_variant = $(1)$(if $(and $(COVERAGE),$(filter $(COV_TOP_RUNS),$(2))),_cov)
# Count file of a run, which the instrumented build names after the case folder and the folder
# above it, and nothing for a plain run: $(1) folder, $(2) case folder
top_counts = $(if $(filter %_cov,$(1)),$(TOP_DIR)/$(1)/coverage_$(notdir $(patsubst %/,%,$(dir $(2))))_$(notdir $(2)).dat)

$(TOP_DIR)/cases/stamp: $(TOP_MODEL)
	@mkdir -p $(@D)
	@if PYTHONPATH=dv/model python3 -m rdm_model.fixed.vectors top --seed $(TOP_SEED) \
	    --out $(@D) > $(@D)/generate.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/generate.log" > $@; fi

# $(1) case, $(2) build, $(3) build folder
define top_test_rules
$(RESULTS)/test/top_$(1)_$(2).result: $(TOP_DIR)/$(3)/build.stamp $(TOP_DIR)/cases/stamp FORCE
	@$(CHECK) $$@ test/top_$(1)_$(2) 900 "TEST PASSED" -- sh -c \
	  'rm -f $(call top_counts,$(3),$(TOP_DIR)/cases/$(1)); \
	   grep -qx ok $(TOP_DIR)/$(3)/build.stamp && grep -qx ok $(TOP_DIR)/cases/stamp && \
	   exec $(TOP_DIR)/$(3)/obj/Vrdm_top +case=$(TOP_DIR)/cases/$(1) \
	   +spacing=$$$$(cat $(TOP_DIR)/cases/$(1)/spacing.txt | grep -v "^#") +ready=50 +seed=$(TOP_SEED) \
	   +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)'
counts_$(RESULTS)/test/top_$(1)_$(2).result := $(call top_counts,$(3),$(TOP_DIR)/cases/$(1))
endef
$(foreach c,$(TOP_CASES),$(foreach b,$(BUILDS),$(eval $(call top_test_rules,$(c),$(b),$(call top_variant,$(b),top_$(c)_$(b))))))

TEST_RESULTS += $(foreach c,$(TOP_CASES),$(foreach b,$(BUILDS),$(RESULTS)/test/top_$(c)_$(b).result))

# SCENARIOS
# Each case is generated on its own so that make can run the generators in parallel.
$(SCN_DIR)/%.stamp: dv/top/scenarios.py $(TOP_MODEL)
	@mkdir -p $(@D)
	@if python3 dv/top/scenarios.py --out $(@D) --case $* --seed $(TOP_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

# $(1) run, $(2) build, $(3) time limit in seconds, $(4) build folder
define scn_test_rules
$(RESULTS)/test/top_$(1)_$(2).result: $(TOP_DIR)/$(4)/build.stamp $(SCN_DIR)/$(call scn_case,$(1)).stamp FORCE
	@$(CHECK) $$@ test/top_$(1)_$(2) $(3) "TEST PASSED" -- sh -c \
	  'rm -f $(TOP_DIR)/$(2)/$(1).bursts $(call top_counts,$(4),$(SCN_DIR)/$(1)) && \
	   grep -qx ok $(TOP_DIR)/$(4)/build.stamp && grep -qx ok $(SCN_DIR)/$(call scn_case,$(1)).stamp && \
	   test -s $(SCN_DIR)/$(1)/spacing_$(2).txt && \
	   exec $(TOP_DIR)/$(4)/obj/Vrdm_top +case=$(SCN_DIR)/$(1) +dump=$(TOP_DIR)/$(2)/$(1).bursts \
	   +spacing=$$$$(cat $(SCN_DIR)/$(1)/spacing_$(2).txt) +ready=50 +seed=$(TOP_SEED) \
	   $$$$(cat $(SCN_DIR)/$(1)/options.txt) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)'
counts_$(RESULTS)/test/top_$(1)_$(2).result := $(call top_counts,$(4),$(SCN_DIR)/$(1))
endef
$(foreach b,$(BUILDS),$(foreach r,$(SCN_CI_$(b)),$(eval $(call scn_test_rules,$(r),$(b),900,$(call top_variant,$(b),top_$(r)_$(b))))))
$(foreach b,$(BUILDS),$(foreach r,$(SCN_LONG_$(b)),$(eval $(call scn_test_rules,$(r),$(b),3600,$(b)))))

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
