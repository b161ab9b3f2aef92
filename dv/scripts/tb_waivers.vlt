`verilator_config

// Warnings in testbench code never stop a test build, the RTL is linted in full
lint_off -file "dv/*"

// With coverage counters in the logic, Verilator cannot order the command processor's
// record request, its arbiter and the front end's record valid, and evaluates them until
// they settle. Without coverage it orders them, because the grant never feeds its own
// request, so the waiver costs only the speed of a coverage build.
lint_off -rule UNOPTFLAT -file "rtl/cmd/pgn_cmd_proc.sv"
