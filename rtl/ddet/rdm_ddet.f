rtl/ddet/rdm_ddet_cordic.sv
rtl/ddet/rdm_ddet.sv
