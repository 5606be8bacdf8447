-f rtl/vt_dmc_common.f
rtl/vt_dmc_large.sv
