`verilator_config
// Package constants are shared by all units, and each unit imports the whole package.
lint_off -rule UNUSEDPARAM -file "*/vae_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/vae_evb_pkg.sv"
