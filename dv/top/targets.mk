TARGET_SEED  ?= 1
TARGET_BUILD := large
TARGET_DIR   := $(TOP_DIR)/targets
TARGETS_PY   := python3 dv/top/targets.py

# Full measurements, outside CI. They run six channels at once, which only the large build's
# rate budget holds.
TARGET_CASES_ber         := ber_11
TARGET_CASES_fixed       := $(addprefix ber_,9 10 11 12 13 14 15)
TARGET_CASES_detect      := detect
TARGET_CASES_false-alarm := noise
TARGET_CASES_fade        := fade
TARGET_NAMES             := ber fixed detect false-alarm fade

# CI versions: case, target and builds
TARGET_SHORT                  := ber_short noise_short fade_short level_drop_short
short_target_ber_short        := ber
short_target_noise_short      := false-alarm
short_target_fade_short       := fade
short_target_level_drop_short := ber
short_builds_ber_short        := small
short_builds_noise_short      := small
short_builds_fade_short       := large small
short_builds_level_drop_short := small

# Adjacent channels, measured on the bit-exact model's receiver because the design takes hours
# for 100,000 bits at 2,400 sym/s. review_adjacent_* checks the design at each rate in CI.
ADJACENT_RATES := 2400 4800 9600
MODEL_TARGETS  := adjacent

.PHONY: targets $(addprefix target-,$(TARGET_NAMES) $(MODEL_TARGETS))

$(TARGET_DIR)/adjacent_%.txt: dv/top/targets.py $(TOP_MODEL) FORCE
	@mkdir -p $(@D)
	@$(TARGETS_PY) adjacent --rate $* --seed $(TARGET_SEED) > $@ 2>&1; echo $$? > $@.status

target-adjacent: $(foreach r,$(ADJACENT_RATES),$(TARGET_DIR)/adjacent_$(r).txt)
	@cat $^ > $(TARGET_DIR)/adjacent.txt; cat $(TARGET_DIR)/adjacent.txt; \
	  for f in $^; do grep -qx 0 $$f.status || exit 1; done

ifneq ($(TOP_F),)

$(TARGET_DIR)/%/case.stamp: dv/top/targets.py dv/top/review.py dv/top/scenarios.py $(TOP_MODEL)
	@mkdir -p $(@D)
	@if $(TARGETS_PY) generate --case $* --out $(TARGET_DIR) --seed $(TARGET_SEED) \
	    > $(@D)/generate.log 2>&1; then echo ok > $@; \
	  else echo "generation failed, see $(@D)/generate.log" > $@; fi

# The harness verdict (the design against the bit-exact model) goes to harness.status for the
# scoring, which fails the target when it is not 0.
define target_run_rules
$(TARGET_DIR)/$(1)/received.txt: $(TOP_DIR)/$(TARGET_BUILD)/build.stamp $(TARGET_DIR)/$(1)/case.stamp
	@rm -f $$@ $(TARGET_DIR)/$(1)/harness.status
	@grep -qx ok $(TOP_DIR)/$(TARGET_BUILD)/build.stamp && grep -qx ok $(TARGET_DIR)/$(1)/case.stamp
	@timeout 10800 $(TOP_DIR)/$(TARGET_BUILD)/obj/Vrdm_top +case=$(TARGET_DIR)/$(1) \
	  +spacing=$$$$(cat $(TARGET_DIR)/$(1)/spacing_$(TARGET_BUILD).txt) +seed=$(TARGET_SEED) \
	  $$$$(cat $(TARGET_DIR)/$(1)/options.txt) +dump=$$@ +verilator+rand+reset+2 \
	  +verilator+seed+$(TARGET_SEED) > $(TARGET_DIR)/$(1)/harness.log 2>&1; \
	  echo $$$$? > $(TARGET_DIR)/$(1)/harness.status
endef
TARGET_CASES := $(sort $(foreach t,$(TARGET_NAMES),$(TARGET_CASES_$(t))))
$(foreach c,$(TARGET_CASES),$(eval $(call target_run_rules,$(c))))

define target_rules
target-$(1): $(addprefix $(TARGET_DIR)/,$(addsuffix /received.txt,$(TARGET_CASES_$(1))))
	@$(TARGETS_PY) score $(1) $(addprefix $(TARGET_DIR)/,$(TARGET_CASES_$(1))) \
	  > $(TARGET_DIR)/$(1).txt; status=$$$$?; cat $(TARGET_DIR)/$(1).txt; exit $$$$status
endef
$(foreach t,$(TARGET_NAMES),$(eval $(call target_rules,$(t))))

targets:
	@$(MAKE) -k --no-print-directory $(addprefix target-,$(TARGET_NAMES) $(MODEL_TARGETS)); status=$$?; \
	  for name in $(TARGET_NAMES) $(MODEL_TARGETS); do printf 'target-%s: ' $$name; \
	    grep -h '^TARGET' $(TARGET_DIR)/$$name.txt 2>/dev/null || echo "no result"; done; \
	  exit $$status

# $(1) case, $(2) build
define target_short_rules
$(RESULTS)/test/target_$(1)_$(2).result: $(TOP_DIR)/$(2)/build.stamp $(TARGET_DIR)/$(1)/case.stamp FORCE
	@$(CHECK) $$@ test/target_$(1)_$(2) 900 "TEST PASSED" -- sh -c \
	  'grep -qx ok $(TOP_DIR)/$(2)/build.stamp && grep -qx ok $(TARGET_DIR)/$(1)/case.stamp || exit 1; \
	   folder=$(TARGET_DIR)/$(1)/$(2); mkdir -p $$$$folder; rm -f $$$$folder/received.txt; \
	   cp $(TARGET_DIR)/$(1)/plan.json $$$$folder/; \
	   $(TOP_DIR)/$(2)/obj/Vrdm_top +case=$(TARGET_DIR)/$(1) \
	     +spacing=$$$$(cat $(TARGET_DIR)/$(1)/spacing_$(2).txt) +seed=$(TOP_SEED) \
	     $$$$(cat $(TARGET_DIR)/$(1)/options.txt) +dump=$$$$folder/received.txt \
	     +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED); echo $$$$? > $$$$folder/harness.status; \
	   $(TARGETS_PY) score $(short_target_$(1)) --short $$$$folder'
endef
$(foreach c,$(TARGET_SHORT),$(foreach b,$(short_builds_$(c)),$(eval $(call target_short_rules,$(c),$(b)))))

TEST_RESULTS += $(foreach c,$(TARGET_SHORT),$(foreach b,$(short_builds_$(c)),$(RESULTS)/test/target_$(c)_$(b).result))

else

targets $(addprefix target-,$(TARGET_NAMES)):
	@echo "$@: rtl/top/rdm_top.f is missing"; exit 1

endif
