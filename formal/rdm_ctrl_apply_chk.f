formal/rdm_ctrl_apply_chk.sv
formal/rdm_ctrl_apply_bind.sv
