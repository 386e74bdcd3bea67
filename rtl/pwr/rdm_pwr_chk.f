rtl/pwr/rdm_pwr_chk.sv
rtl/pwr/rdm_pwr_bind.sv
