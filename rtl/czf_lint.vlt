`verilator_config

// Assertions disable on reset, so rst_n also feeds synchronous logic in them
lint_off -rule SYNCASYNCNET

// The package holds both shipped configurations and the full register map
lint_off -rule UNUSEDPARAM -file "*/czf_pkg.sv"

// The cycle count beside the default code table is read by the testbenches
lint_off -rule UNUSEDPARAM -file "*/czf_default_code_pkg.sv" -match "*DEFAULT_CYCLES_PER_ITER*"
