-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/pwr/rdm_pwr.f
-f rtl/pwr/rdm_pwr_chk.f
dv/tb/pwr/tb_pwr.sv
