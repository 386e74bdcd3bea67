rtl/ra_acc/rdm_ra_acc.sv
