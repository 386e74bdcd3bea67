rtl/ddet/rdm_ddet_chk.sv
rtl/ddet/rdm_ddet_bind.sv
