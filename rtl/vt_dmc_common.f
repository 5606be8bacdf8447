rtl/vt_pkg.sv
rtl/vt_linereq_if.sv
rtl/vt_admit_if.sv
rtl/vt_sched_if.sv
rtl/vt_maint_if.sv
rtl/vt_act_if.sv
rtl/vt_rdtag_if.sv
rtl/vt_rdline_if.sv
rtl/vt_merge_if.sv
rtl/vt_wcommit_if.sv
rtl/vt_rob_if.sv
rtl/vt_eccev_if.sv
rtl/vt_regbus_if.sv
rtl/vt_mrr_if.sv
rtl/vt_dmc.sv
