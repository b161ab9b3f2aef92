`verilator_config

// Each waiver below carries its reason.

// The package holds every shared constant, and no single unit uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pgn_pkg.sv"
