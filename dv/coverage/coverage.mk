# COVERAGE
# Line and branch coverage of the RTL, merged from the counts that the runs of make test write
# (the Makefile's COVERAGE section says which). The runs are results of make test, so that a make
# call with both targets runs each once.
COV_DIR    := $(BUILD)/coverage
COV_REPORT := $(COV_DIR)/report.txt
COV_RESULT := $(RESULTS)/coverage/coverage.result

.PHONY: coverage

# SECTIONS
# A section is a build of the demodulator (BUILDS) or of the random-access demodulator (ra_ and a
# name of RA_BUILDS). COV_SECTIONS names the sections to report, all by default, and only their
# runs are prerequisites, so that one block can be measured alone.
COV_ALL      := $(BUILDS) $(addprefix ra_,$(RA_BUILDS))
COV_SECTIONS ?= $(COV_ALL)
COV_RA       := $(patsubst ra_%,%,$(filter ra_%,$(COV_SECTIONS)))
COV_DEMOD    := $(filter-out ra_%,$(COV_SECTIONS))

# Unit benches of the random-access units are named ra_*, and their counts join its sections only.
COV_TESTS_ra    := $(filter ra_%,$(TESTS))
COV_TESTS_demod := $(filter-out ra_%,$(TESTS))
cov_bench_results = $(if $(filter verilator,$(SIMS)),$(foreach t,$(1),$(foreach s,$(call runs,$(t)), \
                    $(RESULTS)/test/$(t)/verilator.$(s).result)))
cov_bench_counts  = $(if $(filter verilator,$(SIMS)),$(foreach t,$(1),$(foreach s,$(call runs,$(t)), \
                    $(call bench_counts,$(t),$(s)))))
COV_UNIT_RESULTS := $(call cov_bench_results,$(if $(COV_DEMOD),$(COV_TESTS_demod)) $(if $(COV_RA),$(COV_TESTS_ra)))

# A top-level run names its count file in counts_RESULT, beside its rule.
cov_top_counts = $(filter $(TOP_DIR)/$(1)_cov/%,$(foreach r,$(TEST_RESULTS),$(counts_$(r))))
cov_ra_counts  = $(filter $(RA_TOP_DIR)/$(1)_cov/%,$(foreach r,$(TEST_RESULTS),$(counts_$(r))))
COV_TOP_RESULTS := $(foreach r,$(TEST_RESULTS),$(if $(filter $(foreach b,$(COV_DEMOD),$(call cov_top_counts,$(b))) \
                   $(foreach b,$(COV_RA),$(call cov_ra_counts,$(b))),$(counts_$(r))),$(r)))

# REPORT
# The report merges the counts per section and writes one result line per figure and per cover
# point. A missing or unparsed count file fails, and so does a report that is not written. The
# runs are listed again in the summary, so that a run that fails also fails coverage.
coverage: $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS)
	@rm -f $(COV_RESULT)
	@mkdir -p $(dir $(COV_RESULT))
	@$(if $(COVERAGE),python3 dv/coverage/report.py --out $(COV_REPORT) --results $(COV_RESULT) \
	  --builds '$(COV_SECTIONS)' --exclusions dv/coverage/exclusions.txt \
	  --units $(if $(COV_DEMOD),$(call cov_bench_counts,$(COV_TESTS_demod))) \
	  --ra-units $(if $(COV_RA),$(call cov_bench_counts,$(COV_TESTS_ra))) \
	  $(foreach b,$(COV_DEMOD),--top $(b) $(call cov_top_counts,$(b))) \
	  $(foreach b,$(COV_RA),--ra-top ra_$(b) $(call cov_ra_counts,$(b))) || true, \
	  echo "coverage/counts FAIL the test builds count nothing, because COVERAGE is empty" > $(COV_RESULT))
	@sed -n '/^Build/,/^Branches not taken/p' $(COV_REPORT) 2>/dev/null | grep -v '^Branches' || true
	@$(SUMMARY) coverage $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS) $(COV_RESULT)
