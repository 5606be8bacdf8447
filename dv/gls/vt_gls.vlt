`verilator_config
// Only the top-level ports are reachable from cocotb
public_flat_rw -module "vt_dmc_small" -var "clk"
public_flat_rw -module "vt_dmc_small" -var "rst_n"
public_flat_rw -module "vt_dmc_small" -var "irq"
public_flat_rw -module "vt_dmc_small" -var "dram_reset_n"
public_flat_rw -module "vt_dmc_small" -var "p*"
public_flat_rw -module "vt_dmc_small" -var "s?_axi_*"
