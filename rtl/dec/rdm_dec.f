rtl/dec/rdm_dec_pkg.sv
rtl/dec/rdm_dec_queue.sv
rtl/dec/rdm_dec_acs.sv
rtl/dec/rdm_dec_traceback.sv
rtl/dec/rdm_dec.sv
