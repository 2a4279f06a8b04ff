`verilator_config
// Lint waivers, each with its reason

// An output left open on purpose is written as .o_name(), so the intent shows
// at the instance
lint_off -rule PINCONNECTEMPTY

// The package sizes every type for the largest legal build and is shared with
// the testbench, so a build need not use each of its constants
lint_off -rule UNUSEDPARAM -file "*sp_lsu_pkg.sv"
