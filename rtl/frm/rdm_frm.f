rtl/frm/rdm_frm_pkg.sv
rtl/frm/rdm_frm_fifo.sv
rtl/frm/rdm_frm_load.sv
rtl/frm/rdm_frm_corr.sv
rtl/frm/rdm_frm_tail.sv
rtl/frm/rdm_frm.sv
