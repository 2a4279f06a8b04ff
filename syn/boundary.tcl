# Port budget against the clock tree, sourced before clock-tree synthesis,
# global routing and the final report

# The registers beyond the ports sit on a clock tree balanced with ours, so a
# port delay counts from our own tree's arrival at a register, at each corner,
# rather than from the bare clock edge. Up to clock-tree synthesis the clock is
# ideal and the delays of constraints.sdc stand, with the reset added once
# placement has buffered it. Once the tree exists, every port delay counts from
# the clock pin of one of our flops at the conservative end of the tree's
# spread: the flop that the clock reaches last at WC launches the inputs for
# setup, the first at WC captures the outputs, and at BC the first launches
# the inputs for hold and the last captures the outputs. A reference pin's
# arrival is timed at every corner, so the neighbour's tree follows ours
# through each repair. The four flops are chosen again whenever the wires are
# estimated or extracted anew, because which flops the clock reaches first and
# last changes from placement estimates to routed wires. SRAM macros are left
# out of the choice, as the neighbour's registers are flops.
#
# Hold repair aims 20 ps past zero on every path (config.mk), and the port
# paths get 20 ps more: the minimum delays below are stricter than the budget
# of constraints.sdc, because the neighbour's tree and its wires are not ours
# and can drift from them after extraction.
set ::port_max_delay 780
set ::port_min_input_delay 30
set ::port_min_output_delay -70

# Port loads and input transitions, the same as in constraints.sdc
proc port_environment {} {
  set inputs [all_inputs -no_clocks]
  set_input_transition -max 30 $inputs
  set_input_transition -min 15 $inputs
  set_load 6 [all_outputs]
}

# Port delays from four reference clock pins, or from the ideal clock edge
proc port_delays {args} {
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  if {[llength $args] == 0} {
    set_input_delay -clock i_clk -max $::port_max_delay $inputs
    set_input_delay -clock i_clk -min $::port_min_input_delay $inputs
    set_output_delay -clock i_clk -max $::port_max_delay $outputs
    set_output_delay -clock i_clk -min $::port_min_output_delay $outputs
    return
  }
  lassign $args input_setup output_setup input_hold output_hold
  set_input_delay -clock i_clk -max $::port_max_delay -reference_pin $input_setup $inputs
  set_input_delay -clock i_clk -min $::port_min_input_delay -reference_pin $input_hold $inputs
  set_output_delay -clock i_clk -max $::port_max_delay -reference_pin $output_setup $outputs
  set_output_delay -clock i_clk -min $::port_min_output_delay -reference_pin $output_hold $outputs
}

# Some timers keep one reference pin per port for -max and -min alike, the
# last one set, and then time the setup checks of the ports from the hold
# flops without a warning. We read every check's launch or capture back from a
# timed port path and stop the flow where it is not the flop we set. An input
# must match to rounding. At an output the capture edge is the pin's early
# arrival at WC or its late arrival at BC, with the reconvergence credit, so
# the required time may fall short of our expectation from the other arrival
# on the pessimistic side. The bound there only catches a capture that has no
# reference at all.
set ::port_readback_rounding 0.5
set ::port_readback_pessimism 100

proc port_first_path {delay scene direction ports} {
  foreach port $ports {
    set paths [find_timing_paths -path_delay $delay -scenes $scene -$direction $port]
    if {[llength $paths] > 0} {
      return [list [get_full_name $port] [lindex $paths 0]]
    }
  }
  error "boundary: no $delay path at $scene $direction any port"
}

proc port_readback {input_setup output_setup input_hold output_hold} {
  set period [get_property [get_clocks i_clk] period]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set checks [list \
    "input setup" max WC from $input_setup \
      [expr {[get_property $input_setup arrival_max_rise] + $::port_max_delay}] \
    "input hold" min BC from $input_hold \
      [expr {[get_property $input_hold arrival_min_rise] + $::port_min_input_delay}] \
    "output setup" max WC to $output_setup \
      [expr {$period + [get_property $output_setup arrival_max_rise] - $::port_max_delay}] \
    "output hold" min BC to $output_hold \
      [expr {[get_property $output_hold arrival_min_rise] - $::port_min_output_delay}]]
  set lines {}
  set failures {}
  foreach {name delay scene direction reference expected} $checks {
    if {$direction eq "from"} {
      lassign [port_first_path $delay $scene from $inputs] port path
      set point [lindex [get_property $path points] 0]
      set found [get_property $point arrival]
      set low $::port_readback_rounding
      set high $::port_readback_rounding
    } else {
      lassign [port_first_path $delay $scene to $outputs] port path
      set point [lindex [get_property $path points] end]
      set arrival [get_property $point arrival]
      set slack [get_property $path slack]
      if {$delay eq "max"} {
        set found [expr {$arrival + $slack}]
        set low $::port_readback_pessimism
        set high $::port_readback_rounding
      } else {
        set found [expr {$arrival - $slack}]
        set low $::port_readback_rounding
        set high $::port_readback_pessimism
      }
    }
    if {[get_full_name [get_property $point pin]] ne $port} {
      error "boundary: $name path at $scene does not $direction $port"
    }
    set line [format "%s at %s on %s: %.1f ps read back, %.1f ps from %s" \
      $name $scene $port $found $expected [get_full_name $reference]]
    puts "boundary:   $line"
    lappend lines $line
    if {$found < $expected - $low || $found > $expected + $high} {
      lappend failures $line
    }
  }
  set handle [open [file join $::env(REPORTS_DIR) port_reference.log] a]
  puts $handle [join $lines \n]
  close $handle
  if {[llength $failures] > 0} {
    error "boundary: the timer does not time the port delays from their reference flops:\n[join $failures \n]"
  }
}

# Flops at both ends of the tree's spread, for setup (latest arrival, taken
# at WC) and for hold (earliest arrival, taken at BC)
proc port_reference {step} {
  set first_late ""
  set last_late ""
  set first_early ""
  set last_early ""
  set count 0
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match */CLK [get_full_name $pin]]} {
      continue
    }
    set late [get_property $pin arrival_max_rise]
    set early [get_property $pin arrival_min_rise]
    if {$late eq "" || $early eq ""} {
      continue
    }
    if {$count == 0} {
      lassign [list $late $pin $late $pin] late_min first_late late_max last_late
      lassign [list $early $pin $early $pin] early_min first_early early_max last_early
    }
    if {$late < $late_min} { lassign [list $late $pin] late_min first_late }
    if {$late > $late_max} { lassign [list $late $pin] late_max last_late }
    if {$early < $early_min} { lassign [list $early $pin] early_min first_early }
    if {$early > $early_max} { lassign [list $early $pin] early_max last_early }
    incr count
  }
  if {$count == 0} {
    error "boundary: no flop clock pin with an arrival at $step"
  }
  port_delays $last_late $first_late $first_early $last_early
  set line [format "%s: %d flops, WC %.1f to %.1f ps, BC %.1f to %.1f ps" \
    $step $count $late_min $late_max $early_min $early_max]
  puts "boundary: $line"
  foreach {name pin} [list "input setup" $last_late "output setup" $first_late \
                        "input hold" $first_early "output hold" $last_early] {
    puts "boundary:   $name from [get_full_name $pin]"
  }
  set handle [open [file join $::env(REPORTS_DIR) port_reference.log] a]
  puts $handle $line
  close $handle
  port_readback $last_late $first_late $first_early $last_early
}

proc clock_propagated {} {
  return [get_property [get_clocks i_clk] is_propagated]
}

port_environment

# Before the tree: the budget from the ideal edge, the reset included
if {![clock_propagated]} {
  port_delays
}

# The reference flops follow every new estimate or extraction of the wires
if {[info commands estimate_parasitics_stock] eq ""} {
  rename estimate_parasitics estimate_parasitics_stock
  proc estimate_parasitics {args} {
    estimate_parasitics_stock {*}$args
    if {[clock_propagated]} {
      port_reference "estimate_parasitics $args"
    }
  }
  rename read_spef read_spef_stock
  proc read_spef {args} {
    read_spef_stock {*}$args
    if {![clock_propagated]} {
      error "boundary: extracted wires read before the clock is propagated"
    }
    port_reference "read_spef"
  }
}
