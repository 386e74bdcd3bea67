# FORMAL
# Each property is proved alone, at NUM_CH = 4 (NUM_CAR = 2 for the random-access demodulator),
# in its own task of the job's .sby file. The cover tasks of a job must reach every cover point,
# so that an environment that rules out the traffic cannot pass. The jobs read the sources from
# the project root.
FORMAL_JOBS              := ctrl_apply chan_sweep ra_sic
FORMAL_TASKS_ctrl_apply  := cover cover_late cover_loaded shadow_write_idle loaded_set one_marker \
                            state_sequence refused_no_change due_after_flush due_after_park \
                            due_only_expected late_report_flag report_not_lost retire_to_idle \
                            marker_handoff progress
FORMAL_TASKS_chan_sweep  := cover sweep_members sweep_order sweep_bound overrun_rule marker_slot
FORMAL_TASKS_ra_sic      := cover sic_bound own_steps owner_single collect_write_free drop_counted \
                            frame_once handed_legal sic_port_owned step_budget turn_length \
                            round_robin
FORMAL_SECONDS           ?= 900

define formal_rules
$(RESULTS)/formal/$(1)/$(2).result: FORCE
	@rm -rf $(BUILD)/formal/$(1)/$(2)
	@mkdir -p $(BUILD)/formal/$(1)
	@$(CHECK) $$@ formal/$(1)/$(2) $(FORMAL_SECONDS) "" -- \
	  sby -f -d $(BUILD)/formal/$(1)/$(2) formal/$(1).sby $(2)
endef
$(foreach j,$(FORMAL_JOBS),$(foreach t,$(FORMAL_TASKS_$(j)),$(eval $(call formal_rules,$(j),$(t)))))

FORMAL_RESULTS := $(foreach j,$(FORMAL_JOBS),$(foreach t,$(FORMAL_TASKS_$(j)),$(RESULTS)/formal/$(j)/$(t).result))

.PHONY: formal
formal: $(FORMAL_RESULTS)
	@$(SUMMARY) formal $^
