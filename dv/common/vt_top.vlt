`verilator_config
// Only the top-level signals are reachable from cocotb
public_flat_rw -module "vt_dmc_large" -var "*"
public_flat_rw -module "vt_dmc_small" -var "*"
