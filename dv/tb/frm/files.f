-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/frm/rdm_frm.f
-f rtl/frm/rdm_frm_chk.f
dv/tb/frm/tb_frm_pkg.sv
dv/tb/frm/tb_frm.sv
