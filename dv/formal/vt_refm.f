rtl/vt_pkg.sv
rtl/vt_maint_if.sv
rtl/vt_safe_if.sv
rtl/vt_refm_rank.sv
rtl/vt_refm_abo.sv
rtl/vt_refm_window.sv
rtl/vt_refm.sv
dv/checkers/vt_refm_chk.sv
dv/formal/vt_refm_formal.sv
