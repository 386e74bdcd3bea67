-f rtl/common/rdm_common.f
-f rtl/top/rdm_top.f
