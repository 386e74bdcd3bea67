rtl/ctrl/rdm_ctrl_reg_if.sv
rtl/ctrl/rdm_ctrl_counter.sv
rtl/ctrl/rdm_ctrl_shadow.sv
rtl/ctrl/rdm_ctrl_count.sv
rtl/ctrl/rdm_ctrl_admit.sv
rtl/ctrl/rdm_ctrl_apply.sv
rtl/ctrl/rdm_ctrl_regs.sv
rtl/ctrl/rdm_ctrl.sv
