# Host-driven top-level cases that reach cover points no other case reaches. They are written by
# dv/ra_top/reach.py and run by the rules of ra_top_host.mk, which make includes before this file.

RA_REACH_CASES := flush_train capped

define ra_reach_case
$(RA_CASE_DIR)/$(1).stamp: dv/ra_top/reach.py $(RA_HOST_GEN)
	@mkdir -p $$(@D)
	@if PYTHONPATH=dv/model python3 dv/ra_top/reach.py --out $$(@D)/$(1) --case $(1) \
	    --seed $(RA_SEED) > $$(@D)/$(1).log 2>&1; then echo ok > $$@; \
	  else echo "generation failed, see $$(@D)/$(1).log" > $$@; fi
endef
$(foreach c,$(RA_REACH_CASES),$(eval $(call ra_reach_case,$(c))))
$(foreach b,$(RA_BUILDS),$(foreach c,$(RA_REACH_CASES),$(eval $(call ra_host_run,$(c),$(b),900,$(call ra_variant,$(b),ra_top_$(c)_$(b))))))

TEST_RESULTS += $(foreach b,$(RA_BUILDS),$(foreach c,$(RA_REACH_CASES),$(RESULTS)/test/ra_top_$(c)_$(b).result))
