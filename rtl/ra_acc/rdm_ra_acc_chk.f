rtl/ra_acc/rdm_ra_acc_chk.sv
rtl/ra_acc/rdm_ra_acc_bind.sv
