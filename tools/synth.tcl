# Whole-design synthesis and timing estimate of one build
# Words: output folder, file list of the design, then top parameters NAME=VALUE
set out_dir [lindex $argv 0]
set file_list [lindex $argv 1]
set params [lrange $argv 2 end]

# Cell libraries first, for their time unit, then the SRAM macros
read_liberty $::env(SYNTH_LIBS)
set_dont_use $::env(SYNTH_DONT_USE)

# Sources from the file list, relative to its folder
set list_dir [file dirname $file_list]
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources [file join $list_dir $line]
}
close $handle

# SYNTH_TOP names a unit for a layout of that unit alone
set top sp_lsu
if {[info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne ""} {
  set top $::env(SYNTH_TOP)
}
set read_args [list -top $top]
foreach param $params {
  lappend read_args -parameter $param
}
foreach macro $::env(SYNTH_MACROS) {
  lappend read_args -blackbox $macro
}
read_rtl {*}$read_args {*}$sources
set_design_rules -same_polarity

# Modules named in SYNTH_UNITS, such as sp_mdp, keep their borders, so that the
# cell usage also counts their own cells. The netlist runs leave it unset.
# With SYNTH_UNIT_PORTS=1 they also keep the ports of their text, and each
# instance is built in place against the timing of the whole design.
if {[info exists ::env(SYNTH_UNITS)] && $::env(SYNTH_UNITS) ne ""} {
  if {[info exists ::env(SYNTH_UNIT_PORTS)] && $::env(SYNTH_UNIT_PORTS)} {
    set_keep_hierarchy -in_place {*}$::env(SYNTH_UNITS)
  } else {
    set_keep_hierarchy {*}$::env(SYNTH_UNITS)
  }
}
set_thread_count $::env(SYNTH_THREADS)
link_design $top
read_sdc $::env(SYNTH_SDC)

# The layout run also writes the netlist, the stages that eqcheck follows, and
# ASAP7's tie cells in place of constants
if {[info exists ::env(SYNTH_NETLIST)]} {
  set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
  synthesize -stages $::env(SYNTH_STAGES)
  write_verilog $::env(SYNTH_NETLIST)
} else {
  synthesize
}
report_results
report_cell_usage
report_worst_slack -max
report_checks -path_count 1
report_checks -path_count 200000 -format end

# Full worst path into each instance named in SYNTH_PATHS, such as u_mdp
if {[info exists ::env(SYNTH_PATHS)]} {
  foreach unit $::env(SYNTH_PATHS) {
    puts "worst path into $unit"
    report_checks -path_count 1 -to [get_pins -quiet -regexp "${unit}\\..*/D"]
  }
}
