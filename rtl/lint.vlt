`verilator_config
// Every waiver below names its reason.

// Shared packages define every width and code of the block, and a build of one unit uses only some
lint_off -rule UNUSEDPARAM -file "*/sdm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/sdm_regs_pkg.sv"
