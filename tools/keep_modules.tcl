# Unit borders through the layout, sourced after the netlist is read

# The setting is stored in the design, so every later step keeps it. It must
# be in place before the first step that buffers or rebuilds logic.
set_opt_config -keep_module_ports 1
report_opt_config
