dv/coverage/asw_scat_splat_cover.sv
dv/coverage/asw_scat_fill_cover.sv
dv/coverage/asw_scat_cover_bind.sv
