# Slow-corner libraries, RAM macros as black boxes and the RTL of one top, for gatesyn scripts
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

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

# Macros stay black boxes with the timing of their Liberty files: the simulation
# models only give the ports
proc read_design {top file_list} {
  global lib_dir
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
  read_rtl -top $top -ignore_assertions -define ASW_ASAP7_MACROS {*}$blackboxes \
    {*}$macro_files {*}[read_list $file_list]
}
