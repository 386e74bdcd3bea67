rtl/ddet/rdm_ddet_mul_if.sv
rtl/ddet/rdm_ddet_phase_if.sv
rtl/ddet/rdm_ddet_cordic.sv
rtl/ddet/rdm_ddet_mul.sv
rtl/ddet/rdm_ddet_phase.sv
rtl/ddet/rdm_ddet_limit.sv
rtl/ddet/rdm_ddet.sv
