# Cells of each submodule of one unit: gatesyn tools/unit_cells.tcl UNIT OUTDIR
set unit [lindex $argv 0]
set out [lindex $argv 1]
source tools/synth_read.tcl
read_design $unit rtl/asw_flow.f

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
