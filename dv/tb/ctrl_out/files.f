-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/ctrl/rdm_ctrl.f
-f rtl/ctrl/rdm_ctrl_chk.f
-f rtl/out/rdm_out.f
-f rtl/out/rdm_out_chk.f
+incdir+dv/tb/ctrl_out
dv/tb/ctrl_out/rdm_regs_pkg.sv
dv/tb/ctrl_out/tb_ctrl_out_sb.sv
dv/tb/ctrl_out/tb_ctrl_out.sv
-f formal/rdm_ctrl_apply_chk.f
