# Cell count, the layout estimate and the worst setup slack per unit, from a synthesis log
/\[FLOW-040\]/ {
  estimate = $0
  sub(/^Note: \[FLOW-040\] /, "", estimate)
  if ($0 ~ /is missed by/) missed = 1
}
/^worst slack / && !have_worst { worst = $3; have_worst = 1 }

# Cells of each module, from the cell usage, when modules keep their borders
/^=== .* ===$/ {
  module = $2 == "design" && $3 == "hierarchy" ? "whole design" : $2
  modules_seen++
}
module != "" && /^ +[0-9]+ +[0-9.]+ cells$/ {
  if (!(module in module_cells)) module_cells[module] = $1
  module = ""
}
/^Endpoint .*, slack .*, from / {
  endpoint = $2
  sub(/,$/, "", endpoint)
  slack = $4
  sub(/,$/, "", slack)
  start = $6
  unit = endpoint
  if (unit ~ /^g_load_pipe\[[0-9]+\]\./) {
    sub(/\].*/, "]", unit)
    sub(/^g_/, "", unit)
  } else {
    sub(/[.\/].*/, "", unit)
    sub(/^u_/, "", unit)
  }
  if (endpoint !~ /[.\/]/) unit = "ports"
  count[unit]++
  if (!(unit in best) || slack + 0 < best[unit] + 0) {
    best[unit] = slack
    where[unit] = start " -> " endpoint
  }
  endpoints++
}
END {
  if (estimate == "" || !have_worst || endpoints == 0) {
    print "FAIL synthesis log lacks the estimate, the worst slack or the endpoint list"
    exit 0
  }
  print "layout estimate: " estimate
  print "worst setup slack, ideal clocks and fan-out wires: " worst " ps"
  print ""
  printf "%-16s %10s %9s  %s\n", "unit", "slack_ps", "endpoints", "worst path"
  for (unit in best) printf "%-16s %10.1f %9d  %s\n", unit, best[unit], count[unit], where[unit] | "sort -k2 -n"
  close("sort -k2 -n")
  if (modules_seen > 1) {
    print ""
    printf "%-40s %10s\n", "module", "cells"
    for (m in module_cells) printf "%-40s %10d\n", m, module_cells[m] | "sort -k2 -n -r"
    close("sort -k2 -n -r")
  }
  if (missed) print "FAIL the clock is missed by the layout estimate"
}
