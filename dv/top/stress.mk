# Random reconfiguration soak on rdm_top. Each seed of a build is drawn once into two runs on
# the same samples: base, and touch, where only channel A's host activity is drawn again. Each
# run is compared with the model by the harness, then its dump and access log are checked,
# and the other channels must deliver the same bursts in both runs. In a run with an overload
# stall the check takes over the burst comparison from the harness, because bursts may drop.

STRESS_DIR        := $(TOP_DIR)/stress
# CI seeds of each build. Each delivers bursts in both of its runs (base and touch):
#   large 1   six channels at all three rates, a flush during traceback, 5 bursts a run
#   large 2   five of six channels at 9,600 sym/s, 8 and 6 bursts
#   small 1   spacing exactly at S_min, a commit at a burst edge, 9 and 10 bursts
#   small 6   a reset in mid-traffic and flushes of every channel on one sample, 4 bursts a run
STRESS_SEEDS_large ?= 1 2
STRESS_SEEDS_small ?= 1 6
STRESS_LONG_SEEDS ?= $(shell seq 101 400)
STRESS_GEN        := dv/top/stress.py dv/top/scenarios.py dv/top/reconfig.py dv/top/counters.py \
                     include/rdm_regs.h $(TOP_MODEL) $(wildcard dv/model/rdm_model/fixed/timeline.py)

.PHONY: top-stress top-stress-long

ifneq ($(TOP_F),)

# $(1) profile, $(2) build, $(3) seed, $(4) time limit of a run in seconds
define stress_rules
$(STRESS_DIR)/$(1)_$(2)_$(3).stamp: $(STRESS_GEN)
	@mkdir -p $$(@D)
	@if python3 dv/top/stress.py generate --out $(STRESS_DIR)/$(1)_$(2)_$(3) --seed $(3) \
	    --build $(2) --profile $(1) > $$(@D)/$(1)_$(2)_$(3).log 2>&1; then echo ok > $$@; \
	  else echo "generation failed, see $$(@D)/$(1)_$(2)_$(3).log" > $$@; fi

$(RESULTS)/test/stress_$(1)_$(2)_s$(3)_same.result: $(RESULTS)/test/stress_$(1)_$(2)_s$(3)_base.result \
    $(RESULTS)/test/stress_$(1)_$(2)_s$(3)_touch.result FORCE
	@$(CHECK) $$@ test/stress_$(1)_$(2)_s$(3)_same 60 "TEST PASSED" -- python3 dv/top/stress.py same \
	  $(STRESS_DIR)/$(1)_$(2)_$(3)/base.bursts $(STRESS_DIR)/$(1)_$(2)_$(3)/touch.bursts \
	  $(STRESS_DIR)/$(1)_$(2)_$(3)/base/watched.txt
endef

# $(1) profile, $(2) build, $(3) seed, $(4) time limit in seconds, $(5) run (base or touch),
# $(6) build folder
define stress_run_rules
$(RESULTS)/test/stress_$(1)_$(2)_s$(3)_$(5).result: $(TOP_DIR)/$(6)/build.stamp $(STRESS_DIR)/$(1)_$(2)_$(3).stamp FORCE
	@$(CHECK) $$@ test/stress_$(1)_$(2)_s$(3)_$(5) $(4) "TEST PASSED" -- sh -c \
	  'rm -f $(call top_counts,$(6),$(STRESS_DIR)/$(1)_$(2)_$(3)/$(5)); \
	   cat $(STRESS_DIR)/$(1)_$(2)_$(3).log; \
	   grep -qx ok $(TOP_DIR)/$(6)/build.stamp && grep -qx ok $(STRESS_DIR)/$(1)_$(2)_$(3).stamp || exit 1; \
	   dir=$(STRESS_DIR)/$(1)_$(2)_$(3)/$(5); rm -f $$$$dir.bursts $$$$dir.apb $$$$dir.out; \
	   $(TOP_DIR)/$(6)/obj/Vrdm_top +case=$$$$dir +spacing=$$$$(cat $$$$dir/spacing.txt) +seed=$(3) \
	     +dump=$$$$dir.bursts +log=$$$$dir.apb $$$$(cat $$$$dir/options.txt) \
	     +verilator+rand+reset+2 +verilator+seed+$(3) > $$$$dir.out 2>&1; harness=$$$$?; \
	   tail -40 $$$$dir.out; \
	   python3 dv/top/stress.py check $$$$dir --dump $$$$dir.bursts --log $$$$dir.apb \
	     --harness $$$$dir.out --status $$$$harness'
counts_$(RESULTS)/test/stress_$(1)_$(2)_s$(3)_$(5).result := $(call top_counts,$(6),$(STRESS_DIR)/$(1)_$(2)_$(3)/$(5))
endef

$(foreach b,$(BUILDS),$(foreach s,$(STRESS_SEEDS_$(b)),$(eval $(call stress_rules,ci,$(b),$(s),600))))
$(foreach b,$(BUILDS),$(foreach s,$(STRESS_LONG_SEEDS),$(eval $(call stress_rules,long,$(b),$(s),3600))))
$(foreach b,$(BUILDS),$(foreach s,$(STRESS_SEEDS_$(b)),$(foreach r,base touch, \
  $(eval $(call stress_run_rules,ci,$(b),$(s),600,$(r),$(call top_variant,$(b),stress_ci_$(b)_s$(s)_$(r)))))))
$(foreach b,$(BUILDS),$(foreach s,$(STRESS_LONG_SEEDS),$(foreach r,base touch, \
  $(eval $(call stress_run_rules,long,$(b),$(s),3600,$(r),$(b))))))

stress_results = $(foreach b,$(BUILDS),$(foreach s,$(2),$(foreach r,base touch same,$(RESULTS)/test/stress_$(1)_$(b)_s$(s)_$(r).result)))
STRESS_RESULTS      := $(foreach b,$(BUILDS),$(foreach s,$(STRESS_SEEDS_$(b)),$(foreach r,base touch same,$(RESULTS)/test/stress_ci_$(b)_s$(s)_$(r).result)))
STRESS_LONG_RESULTS := $(call stress_results,long,$(STRESS_LONG_SEEDS))
TEST_RESULTS        += $(STRESS_RESULTS)

top-stress: $(STRESS_RESULTS)
	@$(SUMMARY) top-stress $^

top-stress-long: $(STRESS_LONG_RESULTS)
	@$(SUMMARY) top-stress-long $^

else

top-stress top-stress-long:
	@echo "$@: rtl/top/rdm_top.f is missing"; exit 1

endif
