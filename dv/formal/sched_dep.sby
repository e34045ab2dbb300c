[options]
timeout 900
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top asw_sched_unit_formal -G UNIT=4 asw_pkg.sv asw_seg_pkg.sv asw_sched_pkg.sv asw_sched_edf.sv asw_sched_turn.sv asw_sched_late.sv asw_sched_running.sv asw_sched_jobs.sv asw_sched_unit.sv asw_sched_progress_check.sv asw_sched_progress_bind.sv asw_sched_unit_formal.sv
prep -top asw_sched_unit_formal

[files]
../../rtl/pkg/asw_pkg.sv
../../rtl/pkg/asw_seg_pkg.sv
../../rtl/sched/asw_sched_pkg.sv
../../rtl/sched/asw_sched_edf.sv
../../rtl/sched/asw_sched_turn.sv
../../rtl/sched/asw_sched_late.sv
../../rtl/sched/asw_sched_running.sv
../../rtl/sched/asw_sched_jobs.sv
../../rtl/sched/asw_sched_unit.sv
asw_sched_progress_check.sv
asw_sched_progress_bind.sv
asw_sched_unit_formal.sv
