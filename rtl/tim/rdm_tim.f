rtl/tim/rdm_tim_pkg.sv
rtl/tim/rdm_tim_farrow.sv
rtl/tim/rdm_tim_wave.sv
rtl/tim/rdm_tim_ped.sv
rtl/tim/rdm_tim_loop.sv
rtl/tim/rdm_tim_outq.sv
rtl/tim/rdm_tim.sv
