dv/coverage/asw_tc_cover.sv
dv/coverage/asw_tc_cover_bind.sv
