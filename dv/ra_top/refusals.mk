# Top-level cases on commits that admission refuses.

RA_REFUSAL_CASES := pool_refusal locked_bank

define ra_refusal_case
$(RA_CASE_DIR)/$(1).stamp: dv/ra_top/refusals.py dv/ra_top/cases.py $(RA_MODEL)
	@mkdir -p $$(@D)
	@if PYTHONPATH=dv/model python3 dv/ra_top/refusals.py --out $$(@D)/$(1) --case $(1) \
	    --seed $(RA_SEED) > $$(@D)/$(1).log 2>&1; then echo ok > $$@; \
	  else echo "generation failed, see $$(@D)/$(1).log" > $$@; fi
endef
$(foreach c,$(RA_REFUSAL_CASES),$(eval $(call ra_refusal_case,$(c))))
$(foreach b,$(RA_BUILDS),$(foreach c,$(RA_REFUSAL_CASES),$(eval $(call ra_test_rules,$(c),$(b)))))

TEST_RESULTS += $(foreach b,$(RA_BUILDS),$(foreach c,$(RA_REFUSAL_CASES),$(RESULTS)/test/ra_top_$(c)_$(b).result))

