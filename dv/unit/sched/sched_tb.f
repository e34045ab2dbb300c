rtl/pkg/asw_pkg.sv
rtl/pkg/asw_seg_pkg.sv
-f rtl/sched/sched.f
dv/unit/sched/asw_sched_tb_unit.sv
dv/unit/sched/tb_asw_sched.sv
-f dv/formal/sched_checks.f
-f dv/coverage/sched.f
