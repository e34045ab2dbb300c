# Cells of each submodule of one unit: gatesyn tools/unit_cells.tcl UNIT OUTDIR
set unit [lindex $argv 0]
set out [lindex $argv 1]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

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
set macro_files [read_list rtl/common/macros/macros.f]
set blackboxes {}
foreach file $macro_files {
  set macro [file rootname [file tail $file]]
  read_liberty $lib_dir/$macro.lib
  lappend blackboxes -blackbox $macro
}
read_rtl -top $unit -ignore_assertions -define ASW_ASAP7_MACROS {*}$blackboxes \
  {*}$macro_files {*}[read_list rtl/asw_flow.f]

# Every module kept, so the usage report counts each on its own
set_keep_hierarchy -all
read_sdc syn/asw.sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
synthesize -effort low
report_cell_usage > $out/cells.txt

# One line a module, largest first
set modules {}
set handle [open $out/cells.txt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^=== (\S+) ===} $line -> module]} {
    continue
  }
  if {[info exists module] && [regexp {^\s+(\d+)\s+\S+ cells$} $line -> count]} {
    lappend modules [list $module $count]
    unset module
  }
}
close $handle
set handle [open $out/modules.txt w]
foreach entry [lsort -integer -decreasing -index 1 $modules] {
  puts $handle [join $entry " "]
}
close $handle
