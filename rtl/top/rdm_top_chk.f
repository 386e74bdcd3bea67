rtl/top/rdm_top_chk.sv
rtl/top/rdm_top_bind.sv
