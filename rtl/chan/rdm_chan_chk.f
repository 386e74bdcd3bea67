rtl/chan/rdm_chan_chk.sv
rtl/chan/rdm_chan_bind.sv
rtl/chan/rdm_chan_cov.sv
