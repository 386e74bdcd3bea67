-f rtl/common/rdm_common.f
-f rtl/common/rdm_ra_common.f
-f rtl/ra_fcol/rdm_ra_fcol.f
-f rtl/ra_fcol/rdm_ra_fcol_chk.f
dv/coverage/rdm_ra_fcol_cov.sv
dv/tb/ra_fcol/tb_ra_fcol_pkg.sv
dv/tb/ra_fcol/tb_ra_fcol.sv
