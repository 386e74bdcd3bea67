-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/dec/rdm_dec.f
-f rtl/dec/rdm_dec_chk.f
dv/tb/dec/tb_dec_pkg.sv
dv/tb/dec/tb_dec.sv
