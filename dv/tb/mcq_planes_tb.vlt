`verilator_config

// The plane clocks, resets and register ports are driven by the testbench
public_flat_rw -module "mcq_planes_tb" -var "*"
