rtl/out/rdm_out_chk.sv
rtl/out/rdm_out_bind.sv
rtl/out/rdm_out_cov.sv
