// Formal harness for vt_refm at the small build's size, vt_refm_chk bound
module vt_refm_formal
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 1,
    // Cycles the scheduler may take to issue a request or to close a claimed rank
    parameter int unsigned SERVE     = 12,

    // Refresh and alert settings, reset values by default
    parameter int unsigned T_WRP     = 90,
    parameter int unsigned T_RP      = 116,
    parameter int unsigned T_RFC     = 512,
    parameter int unsigned T_RFCSB   = 416,
    parameter int unsigned T_RFM     = 1120,
    parameter int unsigned T_REFI    = 780,
    parameter int unsigned T_REFISB  = 195,
    parameter int unsigned POSTPONE  = 8,
    parameter int unsigned ABO_STUCK = 4096
) (
    input logic    clk,
    input logic    rst_n,
    input vt_cfg_t cfg,
    input logic    enable,
    input logic    alert_n,

    input vt_row_slot_t         row_issued,
    input vt_col_slot_t         col_issued,
    input logic [NUM_RANKS-1:0] rank_closed,
    input logic [NUM_RANKS-1:0] rank_demand,
    input logic [NUM_RANKS-1:0] rank_busy,
    input logic [NUM_RANKS-1:0][(1 << BA_W)-1:0] lat_wait
);

  localparam int unsigned WAIT_W = 8;

  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint ();
  vt_safe_if #(.NUM_PORTS(2), .NUM_RANKS(NUM_RANKS)) safe ();

  logic [NUM_RANKS-1:0] pd_state;
  logic [NUM_RANKS-1:0] sr_state;
  logic [NUM_RANKS-1:0] ref_due;
  logic [NUM_RANKS-1:0] ref_pending;
  logic                 abo_active;
  logic                 alert_stuck;
  logic                 abo_event;
  logic [NUM_RANKS-1:0][3:0] ref_debt;

  // No power-down, self-refresh, commit or timing-safe mode
  assign pd_state           = '0;
  assign sr_state           = '0;
  assign maint.commit_hold  = 1'b0;
  assign safe.state         = SAFE_OFF;
  assign safe.start         = 1'b0;
  assign safe.zq_busy       = 1'b0;

  assign maint.row_issued   = row_issued;
  assign maint.col_issued   = col_issued;
  assign maint.rank_closed  = rank_closed;
  assign maint.rank_demand  = rank_demand;
  assign maint.rank_busy    = rank_busy;
  assign maint.lat_wait     = lat_wait;

  vt_refm #(
      .NUM_RANKS(NUM_RANKS)
  ) u_refm (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .maint      (maint.refm),
      .safe       (safe.refm),
      .enable     (enable),
      .alert_n    (alert_n),
      .pd_state   (pd_state),
      .sr_state   (sr_state),
      .ref_due    (ref_due),
      .ref_pending(ref_pending),
      .abo_active (abo_active),
      .alert_stuck(alert_stuck),
      .abo_event  (abo_event),
      .ref_debt   (ref_debt)
  );

  // Reset in the first cycle, then configuration held and the init done once
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (!cfg.timing_safe && !cfg.pd_en && !cfg.sr_en);
    assume (!(row_issued.valid && row_issued.cmd inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}));
  end

  // Timing set and refresh and alert registers at the parameters above and
  // otherwise at reset. REFSB_MODE and RFM_COUNT are left free.
  always_comb begin
    assume (cfg.timing.t_rcd == 12'd52 && cfg.timing.t_rp == 12'(T_RP) && cfg.timing.t_ras == 12'd52);
    assume (cfg.timing.t_rc == 12'd167 && cfg.timing.t_rtp == 12'd16 && cfg.timing.t_wrp == 12'(T_WRP));
    assume (cfg.timing.t_rrd_s == 12'd8 && cfg.timing.t_rrd_l == 12'd16 && cfg.timing.t_faw == 12'd32);
    assume (cfg.timing.t_ccd_s_rd == 12'd8 && cfg.timing.t_ccd_l_rd == 12'd16);
    assume (cfg.timing.t_ccd_s_wr == 12'd8 && cfg.timing.t_ccd_l_wr == 12'd32);
    assume (cfg.timing.t_wtr_s == 12'd66 && cfg.timing.t_wtr_l == 12'd90 && cfg.timing.t_rtw == 12'd16);
    assume (cfg.timing.t_rank == 12'd12 && cfg.timing.t_rfc == 12'(T_RFC));
    assume (cfg.timing.t_rfcsb == 12'(T_RFCSB) && cfg.timing.t_rfm == 12'(T_RFM));
    assume (cfg.timing.t_xp == 12'd24 && cfg.timing.t_xs == 12'd544);
    assume (cfg.timing.t_mrw == 12'd16 && cfg.timing.t_mrd == 12'd45 && cfg.timing.t_pd == 12'd24);
    assume (cfg.timing.t_csr == 12'd48 && cfg.timing.t_refi_cyc == 16'(T_REFI));
    assume (cfg.timing.t_refisb_cyc == 16'(T_REFISB));
    assume (cfg.ref_postpone == 4'(POSTPONE) && cfg.ref_pullin == 4'd8 && cfg.alert_lat == 4'd2);
    assume (cfg.abo_drain_cyc == 16'd8 && cfg.abo_stuck_cyc == 16'(ABO_STUCK));
  end

  always_ff @(posedge clk) begin
    if (started) begin
      assume (cfg == $past(cfg));
      if ($past(enable)) assume (enable);
    end
  end

  // Row commands of the maintenance owners go only on request. An owner drops
  // its request in the cycle its command issues, so the command is matched
  // against the request of the cycle before.
  function automatic logic requested(vt_maint_req_t req, vt_row_slot_t slot);
    return req.valid && req.slot == MAINT_ROW && req.row_cmd == slot.cmd && req.rank == slot.rank;
  endfunction

  vt_maint_req_t abo_req_q;
  vt_maint_req_t ref_req_q;
  logic maint_cmd;
  logic [NUM_RANKS-1:0] act_blocked;

  always_ff @(posedge clk) begin
    abo_req_q <= maint.abo_req;
    ref_req_q <= maint.ref_req;
    if (!rst_n) begin
      abo_req_q.valid <= 1'b0;
      ref_req_q.valid <= 1'b0;
    end
  end

  assign maint_cmd = row_issued.cmd inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB};
  assign act_blocked = maint.abo_block_act | maint.ref_block_act;

  always_comb begin
    if (row_issued.valid && maint_cmd) begin
      assume (requested(abo_req_q, row_issued) || requested(ref_req_q, row_issued));
    end
    if (row_issued.valid) assume (int'(row_issued.rank) < NUM_RANKS);
  end

  // An ACT block raised in cycle c stops ACTs from c + 1
  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n) && row_issued.valid && row_issued.cmd == ROW_ACT) begin
      assume (!$past(act_blocked[row_issued.rank]));
    end
  end

  // Every request is issued, and every close claim met, within SERVE cycles
  logic [WAIT_W-1:0] abo_wait;
  logic [WAIT_W-1:0] ref_wait;
  logic [NUM_RANKS-1:0][WAIT_W-1:0] close_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abo_wait   <= '0;
      ref_wait   <= '0;
      close_wait <= '0;
    end else begin
      abo_wait <= maint.abo_req.valid ? abo_wait + 1'b1 : '0;
      ref_wait <= maint.ref_req.valid ? ref_wait + 1'b1 : '0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        close_wait[r] <= (maint.abo_close[r] || maint.ref_close[r]) && !rank_closed[r]
            ? close_wait[r] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    assume (abo_wait < WAIT_W'(SERVE));
    assume (ref_wait < WAIT_W'(SERVE));
    for (int r = 0; r < NUM_RANKS; r++) assume (close_wait[r] < WAIT_W'(SERVE));
  end

endmodule
