`verilator_config

// Each waiver below carries its reason.

// The package holds every shared constant, and no single unit uses them all
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pgn_pkg.sv"

// Status signals that the interfaces carry for checkers and monitors, which no unit consumes
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pgn_enc_if.sv" -match "*rsp_hit*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pgn_pass_if.sv" -match "*busy*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/pgn_route_if.sv" -match "*rsp_valid*"
