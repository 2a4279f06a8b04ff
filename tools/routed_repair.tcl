# Timing repair on the extracted routes, sourced after detailed routing

# The stock flow repairs timing last on global routes, and the extracted
# routes can then still miss by a few picoseconds. The small margins leave
# room for the filler cells placed after this step.
repair_routed_timing -setup_margin 10 -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
