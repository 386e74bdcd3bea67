rtl/ra_can/rdm_ra_can_chk.sv
rtl/ra_can/rdm_ra_can_mac_chk.sv
rtl/ra_can/rdm_ra_can_step_chk.sv
rtl/ra_can/rdm_ra_can_bind.sv
