# Clock-tree synthesis: the port budget, and kept registers released for the tree

source [file join [file dirname [info script]] boundary.tcl]

# A unit whose module holds a dont_touch register gets no buffer of its own
# at its clock port from the tree builder. Its registers then join the top's
# tree, and as the module port must stay, the unit's whole subtree hangs on a
# single leaf net of the top's tree, outside the balancing, so that unit sees
# the clock a full subtree later than the rest. We lift dont_touch from the
# registers for the tree alone and set it again right after it, so that every
# later step keeps them as the border list asks.
proc kept_registers {} {
  set kept {}
  foreach cell [all_registers -edge_triggered] {
    if {[[sta::sta_to_db_inst $cell] isDoNotTouch]} {
      lappend kept [get_full_name $cell]
    }
  }
  return $kept
}

if {[info commands clock_tree_synthesis_stock] eq ""} {
  rename clock_tree_synthesis clock_tree_synthesis_stock
  proc clock_tree_synthesis {args} {
    set kept [kept_registers]
    foreach name $kept {
      unset_dont_touch [get_cells $name]
    }
    puts "clock_tree: [llength $kept] dont_touch registers released for the tree"
    catch {clock_tree_synthesis_stock {*}$args} result options

    set missing {}
    foreach name $kept {
      set cell [get_cells -quiet $name]
      if {[llength $cell] != 1} {
        lappend missing $name
        continue
      }
      set_dont_touch $cell
      puts "clock_tree:   kept again $name"
    }
    if {[llength $missing] > 0} {
      error "clock_tree: kept registers lost in the tree: [join $missing {, }]"
    }
    return -options $options $result
  }
}
