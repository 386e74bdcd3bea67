rtl/ra_ctrl/rdm_ra_ctrl_chk.sv
rtl/ra_ctrl/rdm_ra_ctrl_bind.sv
