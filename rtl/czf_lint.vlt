`verilator_config

// Assertions disable on reset, so rst_n also feeds synchronous logic in them
lint_off -rule SYNCASYNCNET

// The package holds both shipped configurations and the full register map
lint_off -rule UNUSEDPARAM -file "*/czf_pkg.sv"
