rtl/ra_fbuf/rdm_ra_fbuf.sv
