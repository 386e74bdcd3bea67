-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
dv/tb/ram_1p/tb_ram_1p_case.sv
dv/tb/ram_1p/tb_ram_1p.sv
