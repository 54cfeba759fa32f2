`verilator_config
// Each waiver names the file and the reason.
