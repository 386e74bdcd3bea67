rtl/ctrl/rdm_ctrl_chk.sv
rtl/ctrl/rdm_ctrl_bind.sv
rtl/ctrl/rdm_ctrl_cov.sv
rtl/ctrl/rdm_ctrl_port_cov.sv
