rtl/ra_dem/rdm_ra_front.sv
rtl/ra_dem/rdm_ra_dem.sv
