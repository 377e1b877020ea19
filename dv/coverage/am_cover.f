dv/coverage/am_amp_cover.sv
dv/coverage/am_csr_cover.sv
dv/coverage/am_fecd_cover.sv
dv/coverage/am_gdm_cover.sv
dv/coverage/am_gmx_cover.sv
dv/coverage/am_looh_cover.sv
dv/coverage/am_lrx_cover.sv
dv/coverage/am_ltx_cover.sv
dv/coverage/am_ohm_cover.sv
dv/coverage/am_pace_cover.sv
dv/coverage/am_snc_cover.sv
dv/coverage/am_tbuf_cover.sv
dv/coverage/bench.vlt
