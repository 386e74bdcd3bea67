rtl/ra_ctrl/rdm_ra_ctrl_pkg.sv
rtl/ra_ctrl/rdm_ra_ctrl_counter.sv
rtl/ra_ctrl/rdm_ra_ctrl_shadow.sv
rtl/ra_ctrl/rdm_ra_ctrl_count.sv
rtl/ra_ctrl/rdm_ra_ctrl_apply.sv
rtl/ra_ctrl/rdm_ra_ctrl_admit.sv
rtl/ra_ctrl/rdm_ra_ctrl_regs.sv
rtl/ra_ctrl/rdm_ra_ctrl.sv
