`verilator_config
// Every waiver names its reason.
