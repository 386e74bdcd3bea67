-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/ddet/rdm_ddet.f
-f rtl/ddet/rdm_ddet_chk.f
dv/tb/ddet/tb_ddet.sv
