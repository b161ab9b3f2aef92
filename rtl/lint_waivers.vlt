`verilator_config

// Each waiver below carries its reason.
