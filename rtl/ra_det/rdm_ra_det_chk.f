rtl/ra_det/rdm_ra_det_chk.sv
rtl/ra_det/rdm_ra_det_bind.sv
