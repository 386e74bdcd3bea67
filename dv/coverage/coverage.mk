# COVERAGE
# Line and branch coverage of the RTL, merged from the counts that the runs of make test write
# (the Makefile's COVERAGE section says which). The runs are results of make test, so that a make
# call with both targets runs each once.
COV_DIR    := $(BUILD)/coverage
COV_REPORT := $(COV_DIR)/report.txt
COV_RESULT := $(RESULTS)/coverage/coverage.result

.PHONY: coverage

# A top-level run names its count file in counts_RESULT, beside its rule.
COV_UNIT_RESULTS := $(if $(filter verilator,$(SIMS)),$(foreach t,$(TESTS),$(foreach s,$(call runs,$(t)), \
                    $(RESULTS)/test/$(t)/verilator.$(s).result)))
COV_UNIT_COUNTS  := $(if $(filter verilator,$(SIMS)),$(foreach t,$(TESTS),$(foreach s,$(call runs,$(t)), \
                    $(call bench_counts,$(t),$(s)))))
COV_TOP_RESULTS  := $(foreach r,$(TEST_RESULTS),$(if $(counts_$(r)),$(r)))
cov_top_counts    = $(filter $(TOP_DIR)/$(1)_cov/%,$(foreach r,$(COV_TOP_RESULTS),$(counts_$(r))))

# REPORT
# The report merges the counts per build and writes one result line per figure and per cover
# point. A missing or unparsed count file fails, and so does a report that is not written. The
# runs are listed again in the summary, so that a run that fails also fails coverage.
coverage: $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS)
	@rm -f $(COV_RESULT)
	@mkdir -p $(dir $(COV_RESULT))
	@$(if $(COVERAGE),python3 dv/coverage/report.py --out $(COV_REPORT) --results $(COV_RESULT) \
	  --builds '$(BUILDS)' --exclusions dv/coverage/exclusions.txt --units $(COV_UNIT_COUNTS) \
	  $(foreach b,$(BUILDS),--top $(b) $(call cov_top_counts,$(b))) || true, \
	  echo "coverage/counts FAIL the test builds count nothing, because COVERAGE is empty" > $(COV_RESULT))
	@sed -n '/^Build/,/^Branches not taken/p' $(COV_REPORT) 2>/dev/null | grep -v '^Branches' || true
	@$(SUMMARY) coverage $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS) $(COV_RESULT)
