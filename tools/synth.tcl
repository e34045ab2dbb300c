# Synthesis of one top at the slow ASAP7 corner: gatesyn tools/synth.tcl TOP OUTDIR
set top [lindex $argv 0]
set out [lindex $argv 1]
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

source tools/synth_read.tcl
read_design $top rtl/[string map {_top ""} $top].f
# No clock tree yet: the ports count from a virtual clock (see syn/asw.sdc)
set port_clock_virtual 1
read_sdc syn/asw.sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Aim at 88% of the period. Placement and the clock tree take 10%, and gatesyn
# trades any time beyond the aim for area, so the rest keeps the 10% clear of
# the spread of the estimate from run to run.
set aim 0.88
set_layout_estimate -figures [list aim $aim]
synthesize -effort low
report_results > $out/results.txt
report_checks -group_count 20 > $out/worst_paths.txt
report_checks -group_count 2000 -format end > $out/endpoints.txt
set handle [open $out/estimate.txt w]
puts $handle "aim $aim of the period"
close $handle
report_estimate -path_count 4 >> $out/estimate.txt
report_cell_usage > $out/cells.txt
write_netlist $out/$top.v
