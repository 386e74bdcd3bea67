rtl/ra_can/rdm_ra_can_chk.sv
rtl/ra_can/rdm_ra_can_bind.sv
