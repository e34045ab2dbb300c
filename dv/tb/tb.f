+define+ASW_TB_HOOKS
-f dv/tb/tb_ports.f
-f dv/formal/axi_checks.f
-f dv/formal/sched_checks.f
-f dv/coverage/cover.f
dv/tb/asw_boost_probe.sv
dv/tb/asw_sched_probe.sv
dv/tb/asw_cmd_probe.sv
dv/tb/asw_abort_check.sv
dv/tb/asw_pause_check.sv
