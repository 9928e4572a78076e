`verilator_config
// Every waiver below names its reason.
