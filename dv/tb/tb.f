+define+ASW_TB_HOOKS
-f dv/tb/tb_ports.f
-f dv/formal/axi_checks.f
-f dv/formal/sched_checks.f
-f dv/coverage/cover.f
dv/tb/asw_boost_probe.sv
