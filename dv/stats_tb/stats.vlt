`verilator_config
// Counters are preset from the testbench to reach their wrap in a short run
public_flat_rw -module "czf_stats" -var "count"
