rtl/pwr/rdm_pwr.sv
