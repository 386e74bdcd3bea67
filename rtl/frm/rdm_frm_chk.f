rtl/frm/rdm_frm_chk.sv
rtl/frm/rdm_frm_bind.sv
rtl/frm/rdm_frm_cov.sv
