`verilator_config

// Warnings in testbench code never stop a test build, the RTL is linted in full
lint_off -file "dv/*"
