# The random-access demodulator's targets measured on rdm_ra_top (large build, four carriers)
# against the floating-point receiver on the same draws. Outside CI, but for the smoke run.

RA_TARGET_DIR   := $(BUILD)/ra_targets
RA_TARGETS      := lone residual two-burst throughput noise
RA_TARGET_JOBS  ?= 2
RA_TARGET_SCALE ?= 1
RA_TARGET_BINDS := dv/ra_top/rdm_ra_bank_dump.sv dv/ra_top/rdm_ra_bank_dump_bind.sv
RA_TARGET_PY    := dv/ra_top/targets.py dv/ra_top/cases.py $(RA_MODEL)

.PHONY: ra-targets $(addprefix ra-target-,$(RA_TARGETS))

# Two harness builds with the bank read-back bound into the SRAM models. The smoke build keeps
# the checkers and assertions of the CI runs. The measurement build leaves them out and runs
# about 2.6 times faster, and its frames are still compared with the bit-exact model.
# $(1) folder, $(2) options, $(3) checker file lists
define ra_target_build
$(RA_TOP_DIR)/$(1)/build.stamp: $(SOURCES) dv/ra_top/harness.cpp $(RA_TARGET_BINDS)
	@mkdir -p $$(@D)
	@if verilator --cc --exe --build --timing -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial unique -CFLAGS -O2 $(2) \
	    -f $(COMMON_F) -f $(MACRO_F) -f rtl/rdm_ra_large.f $(3) $(RA_TARGET_BINDS) \
	    $(addprefix -G,$(RA_PARAMS_large)) --top-module rdm_ra_top \
	    dv/ra_top/harness.cpp -Mdir $$(@D)/obj -j 2 > $$(@D)/build.log 2>&1; then echo ok > $$@; \
	  else echo "build failed, see $$(@D)/build.log" > $$@; fi
endef
$(eval $(call ra_target_build,large_readback,--assert -O2,-f $(CHECKERS_F) $(addprefix -f ,$(RA_CHK_F))))
$(eval $(call ra_target_build,large_measure,-O3,))

# $(1) target. The results file holds the figures, and the run fails only when it cannot run.
define ra_target_rules
ra-target-$(1): $(RA_TOP_DIR)/large_measure/build.stamp
	@grep -qx ok $$< || { cat $$<; exit 1; }
	PYTHONPATH=dv/model nice -n 5 python3 dv/ra_top/targets.py $(1) \
	  --harness $(RA_TOP_DIR)/large_measure/obj/Vrdm_ra_top --out $(RA_TARGET_DIR)/$(1) \
	  --result $(RESULTS)/ra_targets/$(1).txt --jobs $(RA_TARGET_JOBS) --scale $(RA_TARGET_SCALE)
endef
$(foreach t,$(RA_TARGETS),$(eval $(call ra_target_rules,$(t))))

ra-targets: $(addprefix ra-target-,$(RA_TARGETS))

# CI smoke: a frame of four slots on every carrier at Eb/N0 = 12 dB, where every burst must be
# delivered, equal to the model, and the banks read back equal to the model's after SIC.
$(RESULTS)/test/ra_targets_smoke.result: $(RA_TOP_DIR)/large_readback/build.stamp $(RA_TARGET_PY) FORCE
	@$(CHECK) $@ test/ra_targets_smoke 300 "TEST PASSED" -- sh -c \
	  'cat $<; grep -qx ok $< && PYTHONPATH=dv/model python3 dv/ra_top/targets.py smoke \
	   --harness $(RA_TOP_DIR)/large_readback/obj/Vrdm_ra_top --out $(RA_TARGET_DIR)/smoke \
	   --result $(RA_TARGET_DIR)/smoke.txt --jobs 1'

TEST_RESULTS += $(RESULTS)/test/ra_targets_smoke.result
