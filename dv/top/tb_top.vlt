`verilator_config

// Build the four ALU slots of an MPU once as a library of their own. Verilated flat,
// the code of each of the 256 ALU slots is emitted apart, three quarters of the C++ of
// the top. Each call into the library costs about as much as the slots' own logic, so
// the slots of an MPU are grouped, which calls it 64 times a cycle instead of 256. Only
// modules without parameters, interface ports or bound checkers are split off this way,
// because Verilator 5.052 keeps the others flat.
hier_block -module "pgn_mpu_slots"

// Count no lines in the slots' library. Its counters do not start from zero, so a top
// run reported every ALU line hit about 2e11 times in 43,238 cycles. The MPU and routed
// testbenches build the slots flat and count them.
coverage_off -file "rtl/engine/routed/pgn_mpu_slots.sv"
coverage_off -file "rtl/engine/routed/pgn_mpu_alu.sv"

// Waive the record arbiter's request vector at two engines. With coverage counters in
// the reduced top, Verilator takes the vector for one circular signal through the
// arbiter's pick, though no bit depends on itself, and the warning stops the build.
lint_off -rule UNOPTFLAT -file "rtl/cmd/pgn_cmd_record.sv"
