rtl/ra_seq/rdm_ra_seq.sv
