rtl/ra_seq/rdm_ra_seq_chk.sv
rtl/ra_seq/rdm_ra_seq_bind.sv
