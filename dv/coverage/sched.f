dv/coverage/asw_sched_cover.sv
dv/coverage/asw_sched_cover_bind.sv
