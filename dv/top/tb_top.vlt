`verilator_config

// Build the MPU ALU slot once as a library of its own. Verilated flat, the code
// of each of its 256 instances is emitted apart, three quarters of the C++ of
// the top. Only modules without parameters, interface ports or bound checkers
// are split off this way, because Verilator 5.052 keeps the others flat.
hier_block -module "pgn_mpu_alu"
