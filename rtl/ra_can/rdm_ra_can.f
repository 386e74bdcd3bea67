rtl/ra_can/rdm_ra_can_pkg.sv
rtl/ra_can/rdm_ra_can_add.sv
rtl/ra_can/rdm_ra_can_div.sv
rtl/ra_can/rdm_ra_can_sym.sv
rtl/ra_can/rdm_ra_can_mac.sv
rtl/ra_can/rdm_ra_can_step.sv
rtl/ra_can/rdm_ra_can_est.sv
rtl/ra_can/rdm_ra_can_track.sv
rtl/ra_can/rdm_ra_can_rot.sv
rtl/ra_can/rdm_ra_can_regen.sv
rtl/ra_can/rdm_ra_can.sv
