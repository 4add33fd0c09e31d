`verilator_config

// Only the harness signals are reached from the testbench
public_flat_rw -module "mcq_tb" -var "*"
