formal/rdm_chan_sweep_chk.sv
formal/rdm_chan_sweep_bind.sv
