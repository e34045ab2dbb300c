rtl/sched/asw_sched_pkg.sv
rtl/sched/asw_sched_edf.sv
rtl/sched/asw_sched_deficit.sv
rtl/sched/asw_sched_turn.sv
rtl/sched/asw_sched_late.sv
rtl/sched/asw_sched_running.sv
rtl/sched/asw_sched_jobs.sv
rtl/sched/asw_sched_unit.sv
rtl/sched/asw_sched.sv
