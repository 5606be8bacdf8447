rtl/vt_pkg.sv
rtl/vt_ecc_pkg.sv
rtl/vt_init_pkg.sv
rtl/vt_tcheck_pkg.sv
rtl/vt_sched_pkg.sv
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
rtl/vt_tcheck_if.sv
rtl/vt_safe_if.sv
rtl/vt_sync.sv
rtl/vt_sync_reset.sv
rtl/vt_ram_1r1w.sv
rtl/vt_port_fifo.sv
rtl/vt_port_decode.sv
rtl/vt_port_rd.sv
rtl/vt_port_wr.sv
rtl/vt_port_wtrack.sv
rtl/vt_port.sv
rtl/vt_qos_bucket.sv
rtl/vt_qos_arb.sv
rtl/vt_qos.sv
rtl/vt_rdret_rdq.sv
rtl/vt_rdret_rob.sv
rtl/vt_rdret.sv
rtl/vt_txq_age.sv
rtl/vt_txq_wdb.sv
rtl/vt_txq.sv
rtl/vt_tcheck.sv
rtl/vt_bank.sv
rtl/vt_sched_pick.sv
rtl/vt_sched_maint.sv
rtl/vt_sched_issue.sv
rtl/vt_sched_slot.sv
rtl/vt_sched_drain.sv
rtl/vt_sched_owner.sv
rtl/vt_sched_turn.sv
rtl/vt_sched.sv
rtl/vt_refm_rank.sv
rtl/vt_refm_abo.sv
rtl/vt_refm_window.sv
rtl/vt_refm.sv
rtl/vt_pwr.sv
rtl/vt_actgov_subch.sv
rtl/vt_actgov_abo.sv
rtl/vt_actgov_max.sv
rtl/vt_actgov_throttle.sv
rtl/vt_actgov_cap.sv
rtl/vt_actgov.sv
rtl/vt_ecc_enc.sv
rtl/vt_ecc_dec.sv
rtl/vt_ecc_log.sv
rtl/vt_ecc_scrub.sv
rtl/vt_ecc.sv
rtl/vt_apb_bridge.sv
rtl/vt_safe_regs.sv
rtl/vt_regfile.sv
rtl/vt_tblseq.sv
rtl/vt_init_commit.sv
rtl/vt_init.sv
rtl/vt_subch.sv
rtl/vt_safe_ctrl.sv
rtl/vt_dmc.sv
