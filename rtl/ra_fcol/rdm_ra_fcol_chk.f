rtl/ra_fcol/rdm_ra_fcol_chk.sv
rtl/ra_fcol/rdm_ra_fcol_bind.sv
