# Setup and hold at both corners, one line per endpoint, and the worst paths
# in full. Sign-off times setup at WC and hold at BC, and the port delays are
# chosen for those two checks.

set report_dir $::env(REPORTS_DIR)

foreach {scene delay name} {WC max setup BC min hold WC min hold BC max setup} {
  report_checks -path_delay $delay -scenes $scene -format end -sort_by_slack \
    -group_path_count 1000000 -endpoint_path_count 1 -digits 1 \
    > $report_dir/6_${name}_${scene}_endpoints.rpt
  report_checks -path_delay $delay -scenes $scene -sort_by_slack \
    -group_path_count 10 -endpoint_path_count 1 -digits 1 -fields {fanout} \
    > $report_dir/6_${name}_${scene}_paths.rpt
}

# Clock tree of the core clock at each corner
foreach {scene check} {WC -setup BC -hold} {
  set clock_report $report_dir/6_clock_${scene}.rpt
  report_clock_latency -clocks [get_clocks i_clk] -scenes $scene -digits 1 > $clock_report
  report_clock_skew $check -clocks [get_clocks i_clk] -scenes $scene -digits 1 >> $clock_report
}

# Port paths alone: from the inputs and to the outputs, one line per endpoint
foreach {scene delay name} {WC max setup BC min hold WC min hold BC max setup} {
  report_checks -path_delay $delay -scenes $scene -from [all_inputs -no_clocks] -format end \
    -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1 -digits 1 \
    > $report_dir/6_${name}_${scene}_inputs.rpt
  report_checks -path_delay $delay -scenes $scene -to [all_outputs] -format end \
    -sort_by_slack -group_path_count 1000000 -endpoint_path_count 1 -digits 1 \
    > $report_dir/6_${name}_${scene}_outputs.rpt
}

# Paths from an input straight to an output, setup at WC
report_checks -path_delay max -scenes WC -from [all_inputs -no_clocks] -to [all_outputs] \
  -format end -group_path_count 1000000 -endpoint_path_count 1 -digits 1 \
  > $report_dir/6_setup_WC_through.rpt

# The worst port path of each signed-off check in full, which shows the
# reference flop that launches or captures it
foreach {scene delay name} {WC max setup BC min hold} {
  report_checks -path_delay $delay -scenes $scene -from [all_inputs -no_clocks] \
    -format full_clock_expanded -digits 1 > $report_dir/6_${name}_${scene}_input_path.rpt
  report_checks -path_delay $delay -scenes $scene -to [all_outputs] \
    -format full_clock_expanded -digits 1 > $report_dir/6_${name}_${scene}_output_path.rpt
}
