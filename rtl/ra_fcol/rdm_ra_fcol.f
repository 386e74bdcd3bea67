rtl/ra_fcol/rdm_ra_fcol_drop.sv
rtl/ra_fcol/rdm_ra_fcol.sv
