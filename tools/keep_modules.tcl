# Unit borders through the layout, sourced after the netlist is read

# The setting is stored in the design, so every later step keeps it. It must
# be in place before the first step that buffers or rebuilds logic.
set_opt_config -keep_module_ports 1
report_opt_config

# Ties, feedthrough buffers and the drivers of outputs that no unit reads, at
# unit outputs. Repair of tie fan-out moves a tie into the unit that reads it,
# buffer removal joins a port to the net behind it, and dead logic is removed
# across the borders. Each leaves the unit's output without a driver in its
# own module, where the routed netlist can no longer be proved unit by unit.
# The list comes from the synthesized netlist (BORDER_KEEP_TCL).
if {[info exists ::env(BORDER_KEEP_TCL)] && $::env(BORDER_KEEP_TCL) ne ""} {
  source $::env(BORDER_KEEP_TCL)
  set kept 0
  foreach name $border_cells {
    set cell [get_cells -quiet $name]
    if {[llength $cell] != 1} {
      error "keep_modules: no cell $name"
    }
    set_dont_touch $cell
    incr kept
  }
  puts "keep_modules: $kept cells at unit outputs kept"
}
