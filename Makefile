# Raichur-DEMOD build and test

BUILD   ?= build
JOBS    ?= $(shell nproc)
RESULTS := $(BUILD)/results
CHECK   := dv/bin/check.sh
SUMMARY := python3 dv/bin/summary.py

include syn/pdk.mk
include tools/tools.mk

.PHONY: all lint format test elab synth synth-ra mutants mutants-ci clean FORCE
all: lint test elab

# DESIGN
UNITS        := chan pwr tim ddet frm dec ctrl out
COMMON_F     := rtl/common/rdm_common.f
CHECKERS_F   := rtl/common/rdm_common_chk.f
MACRO_F      := dv/macros/macros.f
MACRO_MODELS := $(wildcard dv/macros/*.sv dv/macros/*.v)
TOP_F        := $(wildcard rtl/top/rdm_top.f)
unit_f        = $(firstword $(wildcard rtl/$(1)/rdm_$(1).f) $(wildcard rtl/$(1)/*.f))
SOURCES      := $(shell find rtl dv/macros dv/tb -name '*.sv' -o -name '*.svh' -o -name '*.v' -o -name '*.f' -o -name '*.vlt')

# Shipped builds: contexts, rate budget in 2,400 sym/s units, output pool words
BUILDS       := large small
PARAMS_large := NUM_CH=48 RATE_BUDGET=96 POOL_WORDS=8192
PARAMS_small := NUM_CH=8 RATE_BUDGET=16 POOL_WORDS=2048

# CHECKED ITEMS
# Each item is a top module with parameters, its file list and the list of its checkers and binds.
# The RAM wrappers are checked at flop and macro sizes. Units are checked alone until rdm_top has a
# file list, and a lone unit may leave its interface ports open.
ITEMS             := ram1p_flop ram1p_macro ram2p_flop ram2p_macro
item_top_ram1p_flop   := rdm_ram_1p
item_par_ram1p_flop   := DEPTH=48 WIDTH=64 OUT_REG=1
item_top_ram1p_macro  := rdm_ram_1p
item_par_ram1p_macro  := DEPTH=8192 WIDTH=36
item_top_ram2p_flop   := rdm_ram_2p
item_par_ram2p_flop   := DEPTH=100 WIDTH=40
item_top_ram2p_macro  := rdm_ram_2p
item_par_ram2p_macro  := DEPTH=300 WIDTH=40 OUT_REG=1

ifneq ($(TOP_F),)
ITEMS += $(addprefix top_,$(BUILDS))
$(foreach b,$(BUILDS),$(eval item_top_top_$(b) := rdm_top)$(eval item_par_top_$(b) := $(PARAMS_$(b)))$(eval item_f_top_$(b) := $(TOP_F))$(eval item_chk_top_$(b) := $(filter-out $(CHECKERS_F) rtl/ra_%,$(wildcard rtl/*/rdm_*_chk.f))))
MISSING :=
else
PRESENT := $(foreach u,$(UNITS),$(if $(call unit_f,$(u)),$(u)))
MISSING := $(filter-out $(PRESENT),$(UNITS)) top
ITEMS   += $(foreach u,$(PRESENT),$(foreach b,$(BUILDS),$(u)_$(b)))
$(foreach u,$(PRESENT),$(foreach b,$(BUILDS),$(eval item_top_$(u)_$(b) := rdm_$(u))$(eval item_par_$(u)_$(b) := $(filter NUM_CH=%,$(PARAMS_$(b))))$(eval item_f_$(u)_$(b) := $(call unit_f,$(u)))$(eval item_chk_$(u)_$(b) := $(wildcard rtl/$(u)/rdm_$(u)_chk.f))$(eval item_alone_$(u)_$(b) := 1)))
endif

# The random-access demodulator is checked as whole builds, with the checkers of the units that it
# reuses.
RA_TOP_F          := rtl/common/rdm_ra_common.f rtl/ra_top/rdm_ra_top.f
RA_REUSED_CHK_F   := $(foreach u,chan dec out,rtl/$(u)/rdm_$(u)_chk.f)
RA_PARAMS_large   := NUM_CAR=4 POOL_WORDS=2048 RA_BANKS=4
RA_PARAMS_small   := NUM_CAR=1 POOL_WORDS=512 RA_BANKS=2
ITEMS             += $(addprefix ra_top_,$(BUILDS))
$(foreach b,$(BUILDS),$(eval item_top_ra_top_$(b) := rdm_ra_top)$(eval item_par_ra_top_$(b) := $(RA_PARAMS_$(b)))$(eval item_f_ra_top_$(b) := $(RA_TOP_F))$(eval item_chk_ra_top_$(b) := $(RA_REUSED_CHK_F) $(wildcard rtl/ra_*/rdm_ra_*_chk.f) formal/rdm_ra_sic_chk.f))

$(RESULTS)/%.missing.result: FORCE
	@mkdir -p $(@D)
	@echo "$(notdir $(*D))/$(notdir $*) FAIL missing: no file list for rdm_$(notdir $*)" > $@

# LINT
define lint_rules
$(RESULTS)/lint/$(1).verilator.result: FORCE
	@$(CHECK) $$@ lint/$(1)/verilator 300 "" -- verilator --lint-only -Wall rtl/lint/verilator.vlt \
	  $(if $(item_alone_$(1)),rtl/lint/unit.vlt) \
	  -f $(COMMON_F) -f $(CHECKERS_F) -f $(MACRO_F) $(addprefix -f ,$(item_f_$(1)) $(item_chk_$(1))) \
	  --top-module $(item_top_$(1)) $(addprefix -G,$(item_par_$(1)))
$(RESULTS)/lint/$(1).slang.result: FORCE
	@$(CHECK) $$@ lint/$(1)/slang 300 "" -- slang -Werror -f rtl/lint/slang.f \
	  $(if $(item_alone_$(1)),--allow-toplevel-iface-ports) \
	  -f $(COMMON_F) -f $(CHECKERS_F) -f $(MACRO_F) $(addprefix -f ,$(item_f_$(1)) $(item_chk_$(1))) \
	  --top $(item_top_$(1)) $(addprefix -G,$(item_par_$(1)))
endef
$(foreach i,$(ITEMS),$(eval $(call lint_rules,$(i))))

# FORMATTING
# One result for the tree. The formatter exits 0 on a file that it cannot parse when it only
# verifies, so any message at all fails the check.
FORMAT_FLAGS := rtl/lint/verible.flags
FORMAT_FILES := $(sort $(shell find rtl dv formal syn -name '*.sv' -o -name '*.svh' -o -name '*.v'))

format:
	@verible-verilog-format --flagfile $(FORMAT_FLAGS) --inplace $(FORMAT_FILES)

$(RESULTS)/lint/format.verible.result: FORCE
	@$(CHECK) $@ lint/format/verible 300 "" -- sh -c \
	  'out=$$(verible-verilog-format --flagfile $(FORMAT_FLAGS) --verify --inplace $(FORMAT_FILES) 2>&1); \
	   status=$$?; printf "%s\n" "$$out"; test "$$status" -eq 0 && test -z "$$out"'

LINT_RESULTS := $(foreach i,$(ITEMS),$(RESULTS)/lint/$(i).verilator.result $(RESULTS)/lint/$(i).slang.result) \
                $(RESULTS)/lint/format.verible.result \
                $(foreach u,$(MISSING),$(RESULTS)/lint/$(u).missing.result)
lint: $(LINT_RESULTS)
	@$(SUMMARY) lint $^

# ELABORATION
define elab_rules
$(RESULTS)/elab/$(1).result: FORCE
	@$(CHECK) $$@ elab/$(1) 600 "" -- $(call elab_run,$(item_top_$(1)),$(item_par_$(1)),$(COMMON_F) $(item_f_$(1)))
endef
$(foreach i,$(ITEMS),$(eval $(call elab_rules,$(i))))

ELAB_RESULTS := $(foreach i,$(ITEMS),$(RESULTS)/elab/$(i).result) \
                $(foreach u,$(MISSING),$(RESULTS)/elab/$(u).missing.result)
elab: $(ELAB_RESULTS)
	@$(SUMMARY) elab $^

# TESTS
# A bench lives in dv/tb/NAME with files.f and top module tb_NAME. Its optional test.cfg sets
# seeds, plusargs, plusargs_SEED (added for that seed only), dut (the module the simulator starts
# from a random state) and timeout.
TESTS    ?= $(notdir $(patsubst %/files.f,%,$(wildcard dv/tb/*/files.f)))
SIMS     ?= verilator sim
cfg       = $(shell sed -n 's/^$(2) *= *//p' dv/tb/$(1)/test.cfg 2>/dev/null)
seeds     = $(or $(call cfg,$(1),seeds),1)
timeout   = $(or $(call cfg,$(1),timeout),300)
# A named case in test.cfg's cases runs alone on seed 1 with +case=NAME, beside the seeds.
cases     = $(call cfg,$(1),cases)
runs      = $(call seeds,$(1)) $(call cases,$(1))
run_seed  = $(if $(filter $(2),$(call cases,$(1))),1,$(2))
run_case  = $(if $(filter $(2),$(call cases,$(1))),+case=$(2))

# COVERAGE
# make coverage merges the counts that the runs of make test write, and runs no simulation of its
# own. Every Verilator run of a unit bench counts. Of the top-level runs, those in COV_TOP_RUNS
# (result names) take an instrumented build and the others a plain one, because the counting
# doubles the run time of the top level. The reset cases and the base run of one soak seed per
# build (small seed 6 has a reset) join the top_* and review_* cases. The touch runs and the other
# soak seeds added no line or branch when they were measured, and the reconfiguration, counter,
# queue and target cases run plain. Every CI run of the random-access top level in RA_COV_RUNS
# takes its own instrumented build, which costs that block about half again its run time. The
# probe build stays plain. COVERAGE= builds and runs everything plain.
COVERAGE     ?= yes
COV_FLAGS    := --coverage-line --coverage-user
COV_TOP_RUNS := top_% review_% resets_% stress_ci_large_s1_base stress_ci_small_s6_base
RA_COV_RUNS  := ra_top_%

VERILATOR_TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                      --x-assign unique --x-initial unique -O2 $(if $(COVERAGE),$(COV_FLAGS))
VERILATOR_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(1)
# The benches draw their stimulus from +seed= (the decoder bench from +SEED=).
BENCH_SEED_FLAGS    = +seed=$(1) +SEED=$(1)
bench_counts        = $(BUILD)/test/$(1)/coverage_$(2).dat

# A build is redone when its options change, so that a plain and an instrumented binary are
# never taken for each other. $(1) options
options_file = mkdir -p $(@D) && { echo '$(subst ',,$(strip $(1)))' | cmp -s - $@ || \
               echo '$(subst ',,$(strip $(1)))' > $@; }

define build_rules
$(BUILD)/test/$(1)/options.txt: FORCE
	@$$(call options_file,$(VERILATOR_TB_FLAGS))

$(BUILD)/test/$(1)/verilator.stamp: $(SOURCES) $(BUILD)/test/$(1)/options.txt
	@mkdir -p $$(@D)
	@if verilator $(VERILATOR_TB_FLAGS) -f dv/tb/$(1)/files.f --top-module tb_$(1) \
	    -Mdir $$(@D)/obj -j 2 > $$(@D)/verilator_build.log 2>&1; then echo ok > $$@; \
	  else echo "build failed, see $$(@D)/verilator_build.log" > $$@; fi
endef
$(foreach t,$(TESTS),$(eval $(call build_rules,$(t))))

define test_rules
$(RESULTS)/test/$(1)/verilator.$(2).result: $(BUILD)/test/$(1)/verilator.stamp FORCE
	@$(CHECK) $$@ test/$(1)/verilator/$(2) $(call timeout,$(1)) "TEST PASSED" -- sh -c \
	  'rm -f $(call bench_counts,$(1),$(2)) && grep -qx ok $$< && exec $(BUILD)/test/$(1)/obj/Vtb_$(1) \
	   $(call VERILATOR_RUN_FLAGS,$(call run_seed,$(1),$(2))) $(call BENCH_SEED_FLAGS,$(call run_seed,$(1),$(2))) \
	   $(call run_case,$(1),$(2)) $(call cfg,$(1),plusargs) $(call cfg,$(1),plusargs_$(2)) \
	   $(if $(COVERAGE),+verilator+coverage+file+$(call bench_counts,$(1),$(2)))'
$(RESULTS)/test/$(1)/sim.$(2).result: FORCE
	@$(CHECK) $$@ test/$(1)/sim/$(2) $(call timeout,$(1)) "TEST PASSED" -- \
	  $(call sim_run,dv/tb/$(1)/files.f,tb_$(1),$(call run_seed,$(1),$(2)),$(or $(call cfg,$(1),dut),rdm_$(1)),$(call BENCH_SEED_FLAGS,$(call run_seed,$(1),$(2))) $(call run_case,$(1),$(2)) $(call cfg,$(1),plusargs) $(call cfg,$(1),plusargs_$(2)))
endef
$(foreach t,$(TESTS),$(foreach s,$(call runs,$(t)),$(eval $(call test_rules,$(t),$(s)))))

TEST_RESULTS := $(foreach t,$(TESTS),$(foreach s,$(call runs,$(t)),$(foreach m,$(SIMS),$(RESULTS)/test/$(t)/$(m).$(s).result)))

# Model self-checks, only in a full run
ifeq ($(origin TESTS),file)
ifneq ($(shell find dv/model -name 'test_*.py' 2>/dev/null | head -1),)
TEST_RESULTS += $(RESULTS)/test/model.result
endif
endif
$(RESULTS)/test/model.result: FORCE
	@$(CHECK) $@ test/model 900 "" -- python3 -m pytest -q -p no:cacheprovider dv/model \
	  --junitxml=$(RESULTS)/test/model.junit.xml

# Top-level harness tests add their result files to TEST_RESULTS here. A TESTS list given on
# the command line runs those benches only.
UNIT_RESULTS := $(TEST_RESULTS)
-include dv/top/top.mk
-include $(filter-out dv/top/top.mk,$(sort $(wildcard dv/top/*.mk)))
-include $(sort $(wildcard dv/ra_top/*.mk))
include formal/formal.mk
ifneq ($(origin TESTS),file)
TEST_RESULTS := $(UNIT_RESULTS)
endif

test: $(TEST_RESULTS)
	@$(SUMMARY) test $^

include dv/coverage/coverage.mk

# SYNTHESIS
# The first worst slack line of the report is the setup figure. A missing report, a missing line
# or a figure that is not a number fails like a negative slack. $(1) target, $(2) slack report
synth_slack_check = awk '/^worst slack/ && !found { found = 1; slack = $$3 } \
  END { if (!found || slack !~ /^[-+]?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$$/) { \
          print "$(1): no setup slack figure in $(2)"; exit 1 } \
        if (slack + 0 < 0) { print "$(1): setup slack is negative"; exit 1 } }' $(2)

SYNTH_DIR := $(BUILD)/synth
synth:
	@mkdir -p $(SYNTH_DIR)
	@test -n "$(TOP_F)" || { echo "synth: rtl/top/rdm_top.f is missing"; exit 1; }
	$(call synth_run,rdm_top,$(PARAMS_large),$(COMMON_F) $(TOP_F),syn/rdm_top.sdc,$(SYNTH_DIR)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep RM_IHPSG13 $(SYNTH_DIR)/cells.rpt > $(SYNTH_DIR)/macros.rpt || true
	@cat $(SYNTH_DIR)/slack.rpt $(SYNTH_DIR)/macros.rpt
	@grep -m1 ' cells$$' $(SYNTH_DIR)/cells.rpt
	@$(call synth_slack_check,synth,$(SYNTH_DIR)/slack.rpt)

# The random-access demodulator's large build, with the same clock and port budgets.
SYNTH_RA_DIR := $(BUILD)/synth_ra
synth-ra:
	@mkdir -p $(SYNTH_RA_DIR)
	$(call synth_run,rdm_ra_top,$(RA_PARAMS_large),$(COMMON_F) $(RA_TOP_F),syn/rdm_top.sdc,$(SYNTH_RA_DIR)) \
	  > $(SYNTH_RA_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_RA_DIR)/synth.log; exit 1; }
	@grep RM_IHPSG13 $(SYNTH_RA_DIR)/cells.rpt > $(SYNTH_RA_DIR)/macros.rpt || true
	@cat $(SYNTH_RA_DIR)/slack.rpt $(SYNTH_RA_DIR)/macros.rpt
	@grep -m1 ' cells$$' $(SYNTH_RA_DIR)/cells.rpt
	@$(call synth_slack_check,synth-ra,$(SYNTH_RA_DIR)/slack.rpt)

include syn/pnr.mk

# MUTANTS
MUTANT_IDS    := $(shell awk -F'\t' '!/^#/ && NF >= 7 && $$1 != "id" { print $$1 }' dv/mutants/mutants.tsv)
MUTANT_UNITS  := $(shell sed 's/#.*//' dv/mutants/units_ci.txt)
MUTANT_CI_IDS := $(shell awk -F'\t' -v units="$(MUTANT_UNITS)" 'BEGIN { n = split(units, u, " "); for (i = 1; i <= n; i++) keep[u[i]] = 1 } \
                   !/^#/ && NF >= 7 && $$1 != "id" { split($$2, path, "/"); if (path[2] in keep) print $$1 }' dv/mutants/mutants.tsv)

$(RESULTS)/mutants/%.result: FORCE
	@dv/mutants/run.sh $* $(BUILD)/mutants/$* $@

mutants: $(addprefix $(RESULTS)/mutants/,$(addsuffix .result,$(MUTANT_IDS)))
	@$(SUMMARY) mutants $^

mutants-ci: $(addprefix $(RESULTS)/mutants/,$(addsuffix .result,$(MUTANT_CI_IDS)))
	@$(if $(MUTANT_CI_IDS),,echo "mutants-ci: no unit is listed in dv/mutants/units_ci.txt, so no mutant ran")
	@$(SUMMARY) mutants-ci $^

clean:
	rm -rf $(BUILD)
