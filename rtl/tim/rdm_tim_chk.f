rtl/tim/rdm_tim_chk.sv
rtl/tim/rdm_tim_bind.sv
rtl/tim/rdm_tim_cov.sv
