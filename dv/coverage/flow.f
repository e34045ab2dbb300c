dv/coverage/asw_flow_cover.sv
dv/coverage/asw_flow_solve_cover.sv
dv/coverage/asw_grad_jtag_cover.sv
dv/coverage/asw_flow_cover_bind.sv
