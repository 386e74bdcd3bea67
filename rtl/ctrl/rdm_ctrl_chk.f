rtl/ctrl/rdm_ctrl_chk.sv
rtl/ctrl/rdm_ctrl_bind.sv
