# Host-driven top-level cases that reach cover points no other case reaches. The small build has
# one carrier, so a case of two carriers runs on the large build alone. They are written by
# dv/ra_top/reach.py and run by the rules of ra_top_host.mk, which make includes before this file.

RA_REACH_CASES_large := flush_train flush_queued flush_pending capped two_decoded
RA_REACH_CASES_small := flush_train flush_pending capped two_decoded

define ra_reach_case
$(RA_CASE_DIR)/$(1).stamp: dv/ra_top/reach.py $(RA_HOST_GEN)
	@mkdir -p $$(@D)
	@if PYTHONPATH=dv/model python3 dv/ra_top/reach.py --out $$(@D)/$(1) --case $(1) \
	    --seed $(RA_SEED) > $$(@D)/$(1).log 2>&1; then echo ok > $$@; \
	  else echo "generation failed, see $$(@D)/$(1).log" > $$@; fi
endef
$(foreach c,$(sort $(RA_REACH_CASES_large) $(RA_REACH_CASES_small)),$(eval $(call ra_reach_case,$(c))))
$(foreach b,$(RA_BUILDS),$(foreach c,$(RA_REACH_CASES_$(b)),$(eval $(call ra_host_run,$(c),$(b),900,$(call ra_variant,$(b),ra_top_$(c)_$(b))))))

TEST_RESULTS += $(foreach b,$(RA_BUILDS),$(foreach c,$(RA_REACH_CASES_$(b)),$(RESULTS)/test/ra_top_$(c)_$(b).result))
