# Port budget against the clock tree, added before clock-tree synthesis

# The registers beyond the ports sit on a clock tree balanced with ours, so a
# port delay counts from our own tree's arrival, at each corner, rather than
# from the bare clock edge. Up to clock-tree synthesis the clock is ideal and
# the delays of constraints.sdc stand, with the reset added once placement has
# buffered it. Once the tree is built, every port delay counts from a register
# clock pin at the conservative end of our tree's spread: the latest register
# at WC launches inputs, the earliest at WC captures outputs, and at BC the
# earliest launches and the latest captures. The arrival at a reference pin is
# propagated at each corner and after each extraction, so the neighbour's tree
# follows ours through routing without another step.
#
# Hold margin goes on the port paths only. The minimum delays below are 20 ps
# stricter than the budget of constraints.sdc, because the neighbour's tree
# and its wires are not ours and can drift from them after extraction.
set ::port_max_delay 780
set ::port_min_input_delay 30
set ::port_min_output_delay -70

set inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max $::port_max_delay $inputs
set_input_delay -clock i_clk -min $::port_min_input_delay $inputs
set_output_delay -clock i_clk -max $::port_max_delay [all_outputs]
set_output_delay -clock i_clk -min $::port_min_output_delay [all_outputs]

# Earliest and latest register clock pins of i_clk at one corner, from its
# latency report, which is kept beside the other reports
proc tree_ends {scene} {
  set report [file join $::env(REPORTS_DIR) 4_port_reference_$scene.rpt]
  report_clock_latency -clocks [get_clocks i_clk] -scenes $scene -digits 1 > $report
  set handle [open $report]
  set lines [split [read $handle] "\n"]
  close $handle
  set early ""
  set late ""
  foreach line $lines {
    if {$early eq "" && [regexp {^\s*-?[\d.]+\s+network latency (\S+)$} $line -> pin]} {
      set early $pin
    } elseif {$early ne "" && [regexp {^\s{8,}-?[\d.]+ network latency (\S+)$} $line -> pin]} {
      set late $pin
      break
    }
  }
  if {$early eq "" || $late eq ""} {
    error "boundary: no register clock pins in $report"
  }
  puts "boundary: $scene earliest $early, latest $late"
  return [list $early $late]
}

# The tree is timed once it exists, before the flow's repair of this step
rename clock_tree_synthesis clock_tree_synthesis_stock
proc clock_tree_synthesis {args} {
  clock_tree_synthesis_stock {*}$args
  estimate_parasitics -placement
  lassign [tree_ends WC] setup_early setup_late
  lassign [tree_ends BC] hold_early hold_late

  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set_input_delay -clock i_clk -max $::port_max_delay \
    -reference_pin [get_pins $setup_late] $inputs
  set_input_delay -clock i_clk -min $::port_min_input_delay \
    -reference_pin [get_pins $hold_early] $inputs
  set_output_delay -clock i_clk -max $::port_max_delay \
    -reference_pin [get_pins $setup_early] $outputs
  set_output_delay -clock i_clk -min $::port_min_output_delay \
    -reference_pin [get_pins $hold_late] $outputs
}
