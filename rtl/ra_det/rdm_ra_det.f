rtl/ra_det/rdm_ra_det_pkg.sv
rtl/ra_det/rdm_ra_det_mf.sv
rtl/ra_det/rdm_ra_det_corr.sv
rtl/ra_det/rdm_ra_det_pick.sv
rtl/ra_det/rdm_ra_det_cordic.sv
rtl/ra_det/rdm_ra_det_fine.sv
rtl/ra_det/rdm_ra_det.sv
