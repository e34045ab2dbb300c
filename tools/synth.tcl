# Synthesis of one top at the slow ASAP7 corner: gatesyn tools/synth.tcl TOP OUTDIR
set top [lindex $argv 0]
set out [lindex $argv 1]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}

# Read a .f file list, following nested -f lists
proc read_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
    if {[string match "-f *" $line]} {
      lappend files {*}[read_list [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

foreach lib [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]] {
  read_liberty $lib
}

# Macros stay black boxes with the timing of their Liberty files: the simulation
# models only give the ports
set variant [string map {_top ""} $top]
set macro_files [read_list rtl/common/macros/macros.f]
set blackboxes {}
foreach file $macro_files {
  set macro [file rootname [file tail $file]]
  read_liberty $lib_dir/$macro.lib
  lappend blackboxes -blackbox $macro
}
read_rtl -top $top -ignore_assertions -define ASW_ASAP7_MACROS {*}$blackboxes \
  {*}$macro_files {*}[read_list rtl/$variant.f]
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
