dv/formal/asw_sched_progress_check.sv
dv/formal/asw_sched_progress_bind.sv
