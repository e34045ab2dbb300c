dv/coverage/asw_dep_ctrl_cover.sv
dv/coverage/asw_dep_convert_cover.sv
dv/coverage/asw_dep_cover_bind.sv
