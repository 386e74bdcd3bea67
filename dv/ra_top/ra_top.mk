# Top-level harness tests of the random-access demodulator, on rdm_ra_top in each shipped build.

RA_BUILDS       := large small
RA_PARAMS_large := NUM_CAR=4 POOL_WORDS=2048 RA_BANKS=4
RA_PARAMS_small := NUM_CAR=1 POOL_WORDS=512 RA_BANKS=2
RA_TOP_DIR      := $(BUILD)/ra_top
RA_CASE_DIR     := $(RA_TOP_DIR)/cases
RA_SEED         ?= 1
RA_CHK_F         = $(RA_REUSED_CHK_F) $(sort $(wildcard rtl/ra_*/rdm_ra_*_chk.f)) formal/rdm_ra_sic_chk.f
RA_MODEL        := $(wildcard dv/model/rdm_model/*.py dv/model/rdm_model/fixed/*.py \
                     dv/model/rdm_model/ra/*.py dv/model/rdm_model/ra/fixed/*.py)
ra_top_f         = $(wildcard rtl/rdm_ra_$(1).f)

# Cases in CI and the builds that run them. The small build has one carrier, so cases that
# need more carriers run on the large build alone.
RA_CASES_large := lone_2400 lone_4800 lone_9600 strong_weak twin_frees close_pair noise edges_full \
                  edges_short rows_16 largest_block long_offset all_carriers
RA_CASES_small := lone_2400 lone_4800 lone_9600 strong_weak twin_frees close_pair noise edges_full \
                  edges_short rows_16 largest_block long_offset

.PHONY: ra-cases

# BUILDS
# Each build has a plain harness in $(RA_TOP_DIR)/BUILD and, with COVERAGE, an instrumented one in
# $(RA_TOP_DIR)/BUILD_cov for the runs in RA_COV_RUNS. The instrumented build adds the cover
# modules of dv/coverage and writes each run's counts beside its binary.
RA_OPTIONS       := --cc --exe --build --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique -O2
RA_OPTIONS_plain := $(RA_OPTIONS) -CFLAGS -O2
RA_OPTIONS_cov   := $(RA_OPTIONS) -CFLAGS -g0 -MAKEFLAGS 'OPT_FAST=-O2 OPT_GLOBAL=-O2' $(COV_FLAGS)
RA_FILES_cov     := -f dv/coverage/rdm_ra_cov.f dv/coverage/rdm_cov_dump.cpp
RA_COV_SOURCES   := $(wildcard dv/coverage/rdm_ra_*) $(wildcard dv/coverage/rdm_cov_dump.*)

# $(1) folder, $(2) plain or cov, $(3) build
define ra_build_rules
ifneq ($(call ra_top_f,$(3)),)
$(RA_TOP_DIR)/$(1)/options.txt: FORCE
	@$$(call options_file,$(RA_OPTIONS_$(2)) $(RA_FILES_$(2)))

$(RA_TOP_DIR)/$(1)/build.stamp: $(SOURCES) dv/ra_top/harness.cpp $(if $(filter cov,$(2)),$(RA_COV_SOURCES)) \
    $(RA_TOP_DIR)/$(1)/options.txt
	@mkdir -p $$(@D)
	@if verilator $(RA_OPTIONS_$(2)) $(VERILATOR_COVERAGE) \
	    -f $(COMMON_F) -f $(CHECKERS_F) -f $(MACRO_F) -f $(call ra_top_f,$(3)) \
	    $(addprefix -f ,$(RA_CHK_F)) $(RA_FILES_$(2)) $(addprefix -G,$(RA_PARAMS_$(3))) --top-module rdm_ra_top \
	    dv/ra_top/harness.cpp -Mdir $$(@D)/obj -j 2 > $$(@D)/build.log 2>&1; then echo ok > $$@; \
	  else echo "build failed, see $$(@D)/build.log" > $$@; fi
else
$(RA_TOP_DIR)/$(1)/build.stamp: FORCE
	@mkdir -p $$(@D)
	@echo "rtl/rdm_ra_$(3).f is missing" > $$@
endif
endef
$(foreach b,$(RA_BUILDS),$(eval $(call ra_build_rules,$(b),plain,$(b))))
$(if $(COVERAGE),$(foreach b,$(RA_BUILDS),$(eval $(call ra_build_rules,$(b)_cov,cov,$(b)))))

# Folder of the harness that a CI run takes: $(1) build, $(2) result name
ra_variant = $(1)$(if $(and $(COVERAGE),$(filter $(RA_COV_RUNS),$(2))),_cov)
# Count file of a run on an instrumented harness, named after its case: $(1) folder, $(2) case
ra_counts  = $(if $(filter %_cov,$(1)),$(RA_TOP_DIR)/$(1)/coverage_cases_$(2).dat)

# Each case is generated on its own so that make can run the generators in parallel.
$(RA_CASE_DIR)/%.stamp: dv/ra_top/cases.py $(RA_MODEL)
	@mkdir -p $(@D)
	@if PYTHONPATH=dv/model python3 dv/ra_top/cases.py --out $(@D)/$* --case $* --seed $(RA_SEED) \
	    > $(@D)/$*.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/$*.log" > $@; fi

ra-cases: $(foreach c,$(RA_CASES_large),$(RA_CASE_DIR)/$(c).stamp)

# $(1) case, $(2) build. The case folder gives the spacing and drain time of each build.
define ra_test_rules
$(call ra_test_run,$(1),$(2),$(call ra_variant,$(2),ra_top_$(1)_$(2)))
endef

# $(1) case, $(2) build, $(3) harness folder
define ra_test_run
$(RESULTS)/test/ra_top_$(1)_$(2).result: $(RA_TOP_DIR)/$(3)/build.stamp $(RA_CASE_DIR)/$(1).stamp FORCE
	@$(CHECK) $$@ test/ra_top_$(1)_$(2) 900 "TEST PASSED" -- sh -c \
	  'cat $(RA_TOP_DIR)/$(3)/build.stamp; rm -f $(call ra_counts,$(3),$(1)); mkdir -p $(RA_TOP_DIR)/$(2); \
	   grep -qx ok $(RA_TOP_DIR)/$(3)/build.stamp && \
	   grep -qx ok $(RA_CASE_DIR)/$(1).stamp && \
	   exec $(RA_TOP_DIR)/$(3)/obj/Vrdm_ra_top +case=$(RA_CASE_DIR)/$(1) \
	   +spacing=$$$$(cat $(RA_CASE_DIR)/$(1)/spacing_$(2).txt) +apb=apb_$(2).txt +ready=50 +seed=$(RA_SEED) \
	   +dump=$(RA_TOP_DIR)/$(2)/$(1).packets $$$$(cat $(RA_CASE_DIR)/$(1)/options.txt) \
	   +verilator+rand+reset+2 +verilator+seed+$(RA_SEED)'
counts_$(RESULTS)/test/ra_top_$(1)_$(2).result := $(call ra_counts,$(3),$(1))
endef
$(foreach b,$(RA_BUILDS),$(foreach c,$(RA_CASES_$(b)),$(eval $(call ra_test_rules,$(c),$(b)))))

TEST_RESULTS += $(foreach b,$(RA_BUILDS),$(foreach c,$(RA_CASES_$(b)),$(RESULTS)/test/ra_top_$(c)_$(b).result))
