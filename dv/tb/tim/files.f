-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/tim/rdm_tim.f
-f rtl/tim/rdm_tim_chk.f
dv/tb/tim/tb_tim_pkg.sv
dv/tb/tim/tb_tim_bench.sv
dv/tb/tim/tb_tim_ped_check.sv
dv/tb/tim/tb_tim.sv
