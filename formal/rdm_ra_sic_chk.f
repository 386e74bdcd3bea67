formal/rdm_ra_sic_chk.sv
formal/rdm_ra_sic_bind.sv
formal/rdm_ra_own_chk.sv
formal/rdm_ra_own_bind.sv
