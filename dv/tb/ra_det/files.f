-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f rtl/common/rdm_ra_common.f
-f dv/macros/macros.f
rtl/ddet/rdm_ddet_cordic.sv
-f rtl/ra_det/rdm_ra_det.f
-f rtl/ra_det/rdm_ra_det_chk.f
dv/tb/ra_det/tb_ra_det.sv
