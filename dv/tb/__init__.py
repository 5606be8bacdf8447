"""Top-level testbench: DDR5 device and PHY models and the cocotb environment."""
