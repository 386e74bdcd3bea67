# Top-level cases on the slots that a cancellation marks for another visit.

RA_MARK_CASES := twin_below

define ra_mark_case
$(RA_CASE_DIR)/$(1).stamp: dv/ra_top/sic_marks.py dv/ra_top/cases.py $(RA_MODEL)
	@mkdir -p $$(@D)
	@if PYTHONPATH=dv/model python3 dv/ra_top/sic_marks.py --out $$(@D)/$(1) --case $(1) \
	    --seed $(RA_SEED) > $$(@D)/$(1).log 2>&1; then echo ok > $$@; \
	  else echo "generation failed, see $$(@D)/$(1).log" > $$@; fi
endef
$(foreach c,$(RA_MARK_CASES),$(eval $(call ra_mark_case,$(c))))
$(foreach b,$(RA_BUILDS),$(foreach c,$(RA_MARK_CASES),$(eval $(call ra_test_rules,$(c),$(b)))))

TEST_RESULTS += $(foreach b,$(RA_BUILDS),$(foreach c,$(RA_MARK_CASES),$(RESULTS)/test/ra_top_$(c)_$(b).result))

