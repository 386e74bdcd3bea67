-f dv/tb/ra_fcol/files.f
dv/tb/ra_fcol_small/tb_ra_fcol_small.sv
