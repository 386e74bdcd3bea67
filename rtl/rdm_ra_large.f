-f rtl/common/rdm_common.f
-f rtl/common/rdm_ra_common.f
-f rtl/ra_top/rdm_ra_top.f
