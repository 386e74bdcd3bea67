rtl/dec/rdm_dec_chk.sv
rtl/dec/rdm_dec_bind.sv
rtl/dec/rdm_dec_cov.sv
