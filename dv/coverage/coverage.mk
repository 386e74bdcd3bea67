# COVERAGE
# Line and branch coverage of the RTL in builds of their own under $(COV_DIR). The unit benches run
# with the seeds and plusargs of make test, and the top-level tests of make test run in a second
# make with the same cases, regenerated in the coverage folder.
COV_DIR     := $(BUILD)/coverage
COV_FLAGS   := --coverage-line --coverage-user
COV_DUMP    := $(abspath dv/coverage/rdm_cov_dump.sv dv/coverage/rdm_cov_dump.cpp)
COV_TESTS   := $(filter $(TESTS),$(notdir $(patsubst %/files.f,%,$(wildcard dv/tb/*/files.f))))
COV_REPORT  := $(COV_DIR)/report.txt

.PHONY: coverage coverage-top

# UNIT BENCHES
define cov_build_rules
$(COV_DIR)/test/$(1)/verilator.stamp: $(SOURCES)
	@mkdir -p $$(@D)
	@if verilator $(VERILATOR_TB_FLAGS) $(COV_FLAGS) -f dv/tb/$(1)/files.f --top-module tb_$(1) \
	    -Mdir $$(@D)/obj -j 2 > $$(@D)/verilator_build.log 2>&1; then echo ok > $$@; \
	  else echo "build failed, see $$(@D)/verilator_build.log" > $$@; fi
endef
$(foreach t,$(COV_TESTS),$(eval $(call cov_build_rules,$(t))))

define cov_test_rules
$(COV_DIR)/results/test/$(1)/verilator.$(2).result: $(COV_DIR)/test/$(1)/verilator.stamp FORCE
	@rm -f $(COV_DIR)/test/$(1)/coverage_$(2).dat
	@$(CHECK) $$@ test/$(1)/verilator/$(2) $(call timeout,$(1)) "TEST PASSED" -- sh -c \
	  'grep -qx ok $$< && exec $(COV_DIR)/test/$(1)/obj/Vtb_$(1) $(call VERILATOR_RUN_FLAGS,$(2)) $(call BENCH_SEED_FLAGS,$(2)) \
	   $(call cfg,$(1),plusargs) $(call cfg,$(1),plusargs_$(2)) +verilator+coverage+file+$(COV_DIR)/test/$(1)/coverage_$(2).dat'
endef
$(foreach t,$(COV_TESTS),$(foreach s,$(call seeds,$(t)),$(eval $(call cov_test_rules,$(t),$(s)))))

COV_UNIT_RESULTS := $(foreach t,$(COV_TESTS),$(foreach s,$(call seeds,$(t)),$(COV_DIR)/results/test/$(t)/verilator.$(s).result))

# TOP-LEVEL TESTS
# The harness writes no coverage itself, so a bound module writes the counts when the model
# finishes, into the build folder of its binary (coverage_<case folder>.dat). The -O2 of
# TOP_CFLAGS moves to OPT_FAST, so that the run-once code is compiled without optimization: at
# -O2 the coverage set-up of the large build alone took over 20 minutes to compile. TOP_CFLAGS
# must not be empty, because the simulator's wrapper drops an empty argument.
# The reset cases and the base run of one CI soak seed per build join them (small seed 6 has a
# reset). Under coverage the four reset runs took 368 s and the two soak runs 96 s, about one
# minute of CI on 8 cores. The touch runs and the other seeds would add 292 s more and no line or
# branch (the figures were the same with all of them), so they are left out to keep CI within
# its half hour. The reconfiguration and counter cases are not run here either.
COV_EXTRA       := resets_registers_large resets_first_access_large resets_registers_small \
                   resets_first_access_small stress_ci_large_s1_base stress_ci_small_s6_base
COV_TOP_RESULTS := $(patsubst $(RESULTS)/%,$(COV_DIR)/results/%,$(filter-out %_same_large.result %_same_small.result, \
                   $(filter $(RESULTS)/test/top_% $(RESULTS)/test/review_% $(COV_EXTRA:%=$(RESULTS)/test/%.result), \
                   $(TEST_RESULTS))))
cov_runs         = $(words $(filter %_$(1).result $(COV_DIR)/results/test/stress_ci_$(1)_%,$(COV_TOP_RESULTS)))

coverage-top:
	@rm -f $(COV_DIR)/top/*/coverage_*.dat
	@$(if $(COV_TOP_RESULTS),$(MAKE) -s -k BUILD=$(COV_DIR) TOP_CFLAGS=-g0 OPT_FAST=-O2 VERILATOR_COVERAGE='$(COV_FLAGS) $(COV_DUMP)' \
	  $(COV_TOP_RESULTS) || true,true)

# REPORT
# The report merges the counts per build and writes one result line per figure and per cover
# point. A missing or unparsed count file fails, and so does a report that is not written.
coverage: $(COV_UNIT_RESULTS) coverage-top
	@rm -f $(COV_DIR)/results/coverage.result
	@python3 dv/coverage/report.py --out $(COV_REPORT) --results $(COV_DIR)/results/coverage.result \
	  --builds '$(BUILDS)' --exclusions dv/coverage/exclusions.txt \
	  --units $(foreach t,$(COV_TESTS),$(foreach s,$(call seeds,$(t)),$(COV_DIR)/test/$(t)/coverage_$(s).dat)) \
	  $(foreach b,$(BUILDS),--top $(b) $(COV_DIR)/top/$(b) $(call cov_runs,$(b))) || true
	@sed -n '/^Build/,/^Branches not taken/p' $(COV_REPORT) 2>/dev/null | grep -v '^Branches' || true
	@$(SUMMARY) coverage $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS) $(COV_DIR)/results/coverage.result
