# Unit outputs that nothing reads, kept through the floorplan step

# The stock floorplan removes logic whose outputs nothing reads. With the
# units' borders kept, that leaves unit outputs undriven inside their modules,
# and a unit's netlist can no longer be proved against its RTL on its own. We
# skip that step, so only logic that synthesis already removed is missing.
rename eliminate_dead_logic eliminate_dead_logic_stock
proc eliminate_dead_logic {args} {
  puts "keep_unit_outputs: dead logic left in place"
}
