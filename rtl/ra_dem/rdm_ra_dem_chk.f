rtl/ra_dem/rdm_ra_front_chk.sv
rtl/ra_dem/rdm_ra_dem_chk.sv
rtl/ra_dem/rdm_ra_dem_bind.sv
