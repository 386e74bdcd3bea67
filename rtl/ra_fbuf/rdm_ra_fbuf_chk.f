rtl/ra_fbuf/rdm_ra_fbuf_chk.sv
rtl/ra_fbuf/rdm_ra_fbuf_bind.sv
