// Formal harness for vt_refm with vt_refm_chk bound, one or two ranks
module vt_refm_formal
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 1,
    // Cycles the scheduler may take to issue a request or to close a claimed rank
    parameter int unsigned SERVE     = 12,

    // Refresh and alert settings, fixed in the netlist so that their compares fold
    parameter int unsigned T_WRP     = 90,
    parameter int unsigned T_RP      = 116,
    parameter int unsigned T_RFC     = 512,
    parameter int unsigned T_RFCSB   = 416,
    parameter int unsigned T_RFM     = 1120,
    parameter int unsigned T_REFI    = 780,
    parameter int unsigned T_REFISB  = 195,
    // REF_CFG.POSTPONE is an input, held after reset, within these bounds
    parameter int unsigned POSTPONE_MIN = 1,
    parameter int unsigned POSTPONE_MAX = 15,
    parameter int unsigned PULLIN    = 8,
    parameter int unsigned ALERT_LAT = 2,
    parameter int unsigned ABO_DRAIN = 8,
    parameter int unsigned ABO_STUCK = 4096,
    // Keep the device's refresh and RFM times between maintenance commands
    parameter bit          DEVICE_TIMING = 1'b1,
    // Let the RFMab of a timing-safe RFM window go whenever the sequencer holds no refresh
    parameter bit          CADENCE_RFM   = 1'b0,

    // Timing-safe mode, entered and left as vt_safe_ctrl does, with the real windows
    parameter bit          TIMING_SAFE     = 1'b0,
    parameter int unsigned SAFE_LEAD       = 40,
    parameter int unsigned SAFE_REF_OFFSET = 64,
    parameter int unsigned SAFE_REF_LEN    = 128,
    parameter int unsigned SAFE_RFM_OFFSET = 352,
    parameter int unsigned SAFE_RFM_LEN    = 400,
    parameter int unsigned CADENCE         = 1560
) (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       alert_n,
    input logic       refsb_mode,
    input logic [1:0] rfm_count,
    input logic [3:0] postpone,
    input logic       timing_safe,
    input logic       safe_drained,

    input vt_row_slot_t                          row_issued,
    input vt_col_slot_t                          col_issued,
    input logic         [NUM_RANKS-1:0]          rank_closed,
    input logic         [NUM_RANKS-1:0]          rank_demand,
    input logic         [NUM_RANKS-1:0]          rank_busy,
    input logic         [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] lat_bank,
    input logic         [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] lat_left
);

  localparam int unsigned WAIT_W = 8;

  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint ();
  vt_safe_if #(.NUM_PORTS(2), .NUM_RANKS(NUM_RANKS)) safe ();

  vt_cfg_t cfg;
  logic [NUM_RANKS-1:0] pd_state;
  logic [NUM_RANKS-1:0] sr_state;
  logic [NUM_RANKS-1:0] ref_due;
  logic [NUM_RANKS-1:0] ref_pending;
  logic                 abo_active;
  logic                 alert_stuck;
  logic                 abo_event;
  logic [NUM_RANKS-1:0][3:0] ref_debt;

  vt_safe_state_e safe_state;
  logic           safe_start;

  // Fields the unit reads. REFSB_MODE may change in any cycle.
  always_comb begin
    cfg                     = '0;
    cfg.refsb_mode          = refsb_mode;
    cfg.rfm_count           = rfm_count;
    cfg.timing.t_wrp        = TCK_W'(T_WRP);
    cfg.timing.t_rp         = TCK_W'(T_RP);
    cfg.timing.t_rfc        = TCK_W'(T_RFC);
    cfg.timing.t_rfcsb      = TCK_W'(T_RFCSB);
    cfg.timing.t_rfm        = TCK_W'(T_RFM);
    cfg.timing.t_refi_cyc   = CYC_W'(T_REFI);
    cfg.timing.t_refisb_cyc = CYC_W'(T_REFISB);
    cfg.ref_postpone        = postpone;
    cfg.ref_pullin          = 4'(PULLIN);
    cfg.alert_lat           = 4'(ALERT_LAT);
    cfg.abo_drain_cyc       = CYC_W'(ABO_DRAIN);
    cfg.abo_stuck_cyc       = CYC_W'(ABO_STUCK);
    cfg.cadence_cyc         = CYC_W'(CADENCE);
    cfg.safe.lead           = 8'(SAFE_LEAD);
    cfg.safe.ref_offset     = CYC_W'(SAFE_REF_OFFSET);
    cfg.safe.ref_len        = CYC_W'(SAFE_REF_LEN);
    cfg.safe.rfm_offset     = CYC_W'(SAFE_RFM_OFFSET);
    cfg.safe.rfm_len        = CYC_W'(SAFE_RFM_LEN);
  end

  // No power-down, self-refresh, commit or ZQ run
  assign pd_state          = '0;
  assign sr_state          = '0;
  assign maint.commit_hold = 1'b0;
  assign safe.state        = safe_state;
  assign safe.start        = safe_start;
  assign safe.zq_busy      = 1'b0;

  assign maint.row_issued  = row_issued;
  assign maint.col_issued  = col_issued;
  assign maint.rank_closed = rank_closed;
  assign maint.rank_demand = rank_demand;
  assign maint.rank_busy   = rank_busy;
  assign maint.lat_bank    = lat_bank;
  assign maint.lat_left    = lat_left;

  // Reservation holders are free, and lat_wait and lat_any follow from them
  always_comb begin
    maint.lat_wait = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < BANKS_PER_RANK; b++) begin
        if (lat_bank[r][b]) maint.lat_wait[r][b%(1<<BA_W)] = 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_lat_any
    assign maint.lat_any[r] = |lat_bank[r];
  end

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

  // Reset in the first cycle, and only there. Once set, enable stays set, and
  // RFM_COUNT holds. started is the harness's one initial value, because
  // read_slang takes no initial assumption, and marks the first cycle of a trace.
  logic started = 1'b0;
  logic rst_q;
  logic enable_q;
  logic [1:0] rfm_count_q;
  logic [3:0] postpone_q;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    rst_q       <= rst_n;
    enable_q    <= enable && rst_n;
    rfm_count_q <= rfm_count;
    postpone_q  <= postpone;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && rst_q) assume (rst_n);
    if (started && rst_q && enable_q) assume (enable);
    if (started && rst_q) assume (rfm_count == rfm_count_q);
    if (started && rst_q) assume (postpone == postpone_q);
    assume (32'(postpone) >= POSTPONE_MIN && 32'(postpone) <= POSTPONE_MAX);
    assume (!(row_issued.valid && row_issued.cmd inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}));
  end

  // Timing-safe mode as vt_safe_ctrl moves it. Entry waits for no recovery,
  // no refresh owed and ceil(T_RFC / 8) + 16 cycles without a refresh, and
  // safe_drained stands for empty queues and an idle slot engine when leaving.
  // REFSB_MODE stays clear while the mode is on, as software must keep it.
  localparam int unsigned SETTLE = (T_RFC + PHASES - 1) / PHASES + 16;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  logic [SETTLE_W-1:0] settle_left;
  logic                safe_settled;
  logic                safe_refresh;

  assign safe_refresh = row_issued.valid && row_issued.cmd inside {ROW_REFAB, ROW_REFSB};
  assign safe_settled = !abo_active && ref_debt == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !TIMING_SAFE) begin
      safe_state  <= SAFE_OFF;
      safe_start  <= 1'b0;
      settle_left <= '0;
    end else begin
      safe_start <= 1'b0;
      unique case (safe_state)
        SAFE_OFF: begin
          if (timing_safe && enable) begin
            safe_state  <= SAFE_ENTERING;
            settle_left <= SETTLE_W'(SETTLE);
          end
        end
        SAFE_ENTERING: begin
          if (!timing_safe) begin
            safe_state <= SAFE_OFF;
          end else if (!safe_settled || safe_refresh) begin
            settle_left <= SETTLE_W'(SETTLE);
          end else if (settle_left != '0) begin
            settle_left <= settle_left - 1'b1;
          end else begin
            safe_state <= SAFE_ON;
            safe_start <= 1'b1;
          end
        end
        SAFE_ON: begin
          if (!timing_safe) safe_state <= SAFE_LEAVING;
        end
        default: begin
          if (safe_drained && !safe.window_open) safe_state <= SAFE_OFF;
        end
      endcase
    end
  end

  // The scheduler issues the windows' commands in time, so no window runs
  // past its LENGTH. Their SERVE cycles alone would not fit four RFMs.
  always_comb begin
    if (safe_state inside {SAFE_ON, SAFE_LEAVING}) assume (!refsb_mode);
    assume (!safe.window_err);
  end

  // Row commands of the maintenance owners go only on request. An owner drops
  // its request in the cycle its command issues, so the command is matched
  // against the request of the cycle before.
  function automatic logic requested(vt_maint_req_t req, vt_row_slot_t slot);
    return req.valid && req.slot == MAINT_ROW && req.row_cmd == slot.cmd && req.rank == slot.rank;
  endfunction

  vt_maint_req_t abo_req_q;
  vt_maint_req_t ref_req_q;
  logic hold_q;
  logic maint_cmd;
  logic cadence_rfm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abo_req_q <= '0;
      ref_req_q <= '0;
      hold_q    <= 1'b0;
    end else begin
      abo_req_q <= maint.abo_req;
      ref_req_q <= maint.ref_req;
      hold_q    <= |u_refm.refresh_hold;
    end
  end

  assign maint_cmd = row_issued.cmd inside {ROW_REFAB, ROW_REFSB, ROW_RFMAB};

  // The RFM window's request is gated by the sequencer's refresh holds, so
  // its RFMab may meet an alert but never lands between an alert and a
  // rank's first RFM. The window itself is left out, and its RFMab goes in
  // any cycle after one without a hold, on any rank, except in the drain.
  // The sequencer does not count an RFMab there, and vt_refm_chk exempts a
  // running window from the RFM count, which this harness does not start.
  assign cadence_rfm = CADENCE_RFM && enable && row_issued.cmd == ROW_RFMAB && !hold_q &&
      u_refm.u_abo.state != 2'd1;

  always_comb begin
    if (row_issued.valid && maint_cmd) begin
      assume (requested(abo_req_q, row_issued) || requested(ref_req_q, row_issued) || cadence_rfm);
    end
    if (row_issued.valid) assume (int'(row_issued.rank) < NUM_RANKS);
  end

  // Device timing that the scheduler keeps: no refresh or RFM starts on a rank
  // until its last RFMab's tRFM and its last refresh's tRFC or tRFCsb are over
  localparam int unsigned BUSY_W = TCK_W - PHASE_W + 1;

  logic [NUM_RANKS-1:0][BUSY_W-1:0] busy_left;
  logic [BUSY_W-1:0] busy_load;

  always_comb begin
    unique case (row_issued.cmd)
      ROW_REFAB: busy_load = BUSY_W'((T_RFC + 32'(row_issued.phase) + PHASES - 1) / PHASES);
      ROW_REFSB: busy_load = BUSY_W'((T_RFCSB + 32'(row_issued.phase) + PHASES - 1) / PHASES);
      default:   busy_load = BUSY_W'((T_RFM + 32'(row_issued.phase) + PHASES - 1) / PHASES);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_left <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (row_issued.valid && maint_cmd && row_issued.rank == RANK_W'(r)) begin
          busy_left[r] <= busy_load - 1'b1;
        end else if (busy_left[r] != '0) begin
          busy_left[r] <= busy_left[r] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (DEVICE_TIMING && row_issued.valid && maint_cmd) assume (busy_left[row_issued.rank] == '0);
  end

  // The sequencer keeps the same timers, which the induction cannot see on its own
  f_busy_copy :
  assert property (@(posedge clk) !rst_n || busy_left == u_refm.u_abo.busy_left);

  // RFMab credits. A credit's tail after the tRFM is at most ALERT_LAT cycles,
  // and with the device's timing the older tail has fewer than ALERT_LAT
  // cycles left and none when a third RFMab issues, so the two credits count
  // exactly the RFMabs that count for an alert.
  logic credit_ok;

  always_comb begin
    credit_ok = u_refm.u_vt_refm_chk.credit_two_ok || !DEVICE_TIMING;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (32'(u_refm.u_abo.credit_tail[r]) > ALERT_LAT) credit_ok = 1'b0;
      if (32'(u_refm.u_abo.credit_prev[r]) > ALERT_LAT) credit_ok = 1'b0;
      if (DEVICE_TIMING && 32'(u_refm.u_abo.credit_prev[r]) + 1 > ALERT_LAT) credit_ok = 1'b0;
    end
  end

  f_rfm_credit_two :
  assert property (@(posedge clk) !rst_n || credit_ok);

  // Without timing-safe mode the windows never start. Stated for the
  // induction, which may otherwise start from a running window.
  f_safe_off :
  assert property (@(posedge clk) !rst_n || TIMING_SAFE || !u_refm.window_active);

  // Every request is issued, and every close claim met, within SERVE cycles.
  // Cycles in which device timing keeps the requested rank busy are not
  // counted, because the scheduler cannot issue there.
  logic [WAIT_W-1:0] abo_wait;
  logic [WAIT_W-1:0] ref_wait;
  logic [NUM_RANKS-1:0][WAIT_W-1:0] close_wait;
  logic abo_free;
  logic ref_free;

  function automatic logic rank_free(logic [RANK_W-1:0] rank);
    return !DEVICE_TIMING || int'(rank) >= NUM_RANKS || busy_left[rank] == '0;
  endfunction

  assign abo_free = rank_free(maint.abo_req.rank);
  assign ref_free = rank_free(maint.ref_req.rank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abo_wait   <= '0;
      ref_wait   <= '0;
      close_wait <= '0;
    end else begin
      abo_wait <= maint.abo_req.valid ? abo_wait + WAIT_W'(abo_free) : '0;
      ref_wait <= maint.ref_req.valid ? ref_wait + WAIT_W'(ref_free) : '0;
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

  // The drain length settles three cycles after reset, and the induction
  // would otherwise start from any value
  localparam int unsigned SPENT = (T_WRP + PHASES - 1) / PHASES + (T_RP + PHASES - 1) / PHASES +
      ALERT_LAT + 5;
  localparam int unsigned BUDGET = (SPENT >= 72) ? 0 : 72 - SPENT;
  // Columns are picked until three cycles before the drain window ends
  localparam int unsigned DRAIN_CYC = (ABO_DRAIN < BUDGET) ? ABO_DRAIN : BUDGET;
  localparam int unsigned DRAIN = (DRAIN_CYC > 3) ? DRAIN_CYC - 3 : 0;

  logic [1:0] settle_cyc;
  logic       drain_set_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) settle_cyc <= '0;
    else if (settle_cyc != 2'd3) settle_cyc <= settle_cyc + 1'b1;
  end

  assign drain_set_ok = (settle_cyc < 2'd1 || 32'(u_refm.window_spent) == SPENT) &&
      (settle_cyc < 2'd2 || u_refm.drain_budget == CYC_W'(BUDGET)) &&
      (settle_cyc < 2'd3 || u_refm.drain_len == CYC_W'(DRAIN));

  f_window_drain_len :
  assert property (@(posedge clk) !rst_n || drain_set_ok);

  // Lemmas of the first-RFM window, which depend on SERVE and so hold in this
  // harness only. Until a rank's first RFM, the drain counts down with the
  // time since the alert, the RFM request is up from the end of the drain
  // (from the alert after a recovery), and a refresh taken first is requested
  // from the alert. A rank still waiting is never in a tRFM, and a refresh
  // running on it holds the request for at most REF_BUSY cycles. Each rank
  // ahead of it can take one more request and one more refresh service.
  localparam int unsigned REF_MAX = (T_RFC > T_RFCSB) ? T_RFC : T_RFCSB;
  localparam int unsigned REF_BUSY = (REF_MAX + 2 * PHASES - 2) / PHASES;
  localparam int unsigned SUM_W = CYC_W + 2;

  logic [    SUM_W-1:0] first_since;
  logic [NUM_RANKS-1:0] first_open;
  logic [    SUM_W-1:0] ref_busy_sum;
  logic [    SUM_W-1:0] rfm_bound;
  logic [    SUM_W-1:0] ref_bound;
  logic [    SUM_W-1:0] ref_ahead;
  logic [    SUM_W-1:0] own_bound;
  logic [    SUM_W-1:0] own_ahead;
  logic                 drain_ok;
  logic                 rfm_ok;
  logic                 ref_ok;
  logic                 busy_ok;
  logic                 open_ok;

  assign first_since = SUM_W'(u_refm.u_vt_refm_chk.since_q);
  assign first_open  = u_refm.u_vt_refm_chk.first_left;
  assign rfm_bound   = SUM_W'(u_refm.drain_len) + SUM_W'(NUM_RANKS * (SERVE + 1 + REF_BUSY) + 1) +
      SUM_W'(abo_wait);

  // Refreshes taken first go before any other, so each one already issued
  // adds one service to the wait of the ranks left
  always_comb begin
    ref_ahead = SUM_W'(NUM_RANKS);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (first_open[r] && u_refm.u_abo.ref_first[r]) ref_ahead -= 1'b1;
    end
    ref_bound = SUM_W'(ref_wait) + 1'b1 + ref_ahead * SUM_W'(SERVE + 1);
  end

  // A REFab we request ourselves is up from the cycle after the alert. With
  // more than two ranks each of our REFabs already issued adds one service.
  always_comb begin
    own_ahead = SUM_W'(NUM_RANKS - 1);
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (u_refm.u_abo.ref_own[r]) own_ahead -= 1'b1;
    end
    own_bound = SUM_W'(abo_wait) + 1'b1 + own_ahead * SUM_W'(SERVE + 1);
  end

  always_comb begin
    ref_busy_sum = '0;
    busy_ok      = 1'b1;
    open_ok      = 1'b1;
    ref_ok       = 1'b1;
    rfm_ok       = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (first_open[r] && !u_refm.u_abo.busy_rfm[r]) ref_busy_sum += SUM_W'(busy_left[r]);
      if (!u_refm.u_abo.busy_rfm[r] && busy_left[r] > BUSY_W'(REF_BUSY)) busy_ok = 1'b0;
      if (first_open[r] && u_refm.u_abo.busy_rfm[r] && busy_left[r] != '0) open_ok = 1'b0;
      if (first_open[r] && u_refm.u_vt_refm_chk.rfm_seen[r] != '0) open_ok = 1'b0;
      if (first_open[r] && u_refm.u_abo.ref_first[r] &&
          !(u_refm.u_abo.state == 2'd2 && u_refm.critical[r] && busy_left[r] == '0 &&
            first_since <= (u_refm.u_abo.ref_own[r] ? own_bound : ref_bound))) begin
        ref_ok = 1'b0;
      end
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (first_open[r] && u_refm.u_abo.state == 2'd2 && !u_refm.u_abo.ref_first[r] &&
          first_since + ref_busy_sum > rfm_bound) begin
        rfm_ok = 1'b0;
      end
    end
  end

  assign drain_ok = !(|first_open && u_refm.u_abo.state == 2'd1) ||
      (CYC_W + 1)'(first_since) + (CYC_W + 1)'(u_refm.u_abo.drain_left) ==
      (CYC_W + 1)'(u_refm.drain_len);

  f_window_drain :
  assert property (@(posedge clk) !rst_n || drain_ok);
  f_window_rfm :
  assert property (@(posedge clk) !rst_n || rfm_ok);
  f_window_ref :
  assert property (@(posedge clk) !rst_n || ref_ok);
  f_window_busy :
  assert property (@(posedge clk) !rst_n || busy_ok);
  f_window_open :
  assert property (@(posedge clk) !rst_n || open_ok);

  // No rank is ever in self-refresh here, so a recovery serves every rank and
  // the sequencer waits for the same first RFMs as the gate model, which
  // starts no recovery while ALERT_STUCK is set. A refresh taken first comes
  // only with an alert after a recovery, which has no drain.
  logic [NUM_RANKS-1:0] owing;
  logic                 pending_ok;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      owing[r] = u_refm.u_abo.rfm_left[r] != '0 &&
          !(u_refm.u_abo.busy_rfm[r] && busy_left[r] != '0);
    end
  end

  assign pending_ok = (u_refm.u_abo.served == '0 || u_refm.u_abo.served == '1) &&
      (u_refm.u_vt_refm_chk.served == '0 || u_refm.u_vt_refm_chk.served == '1) &&
      (u_refm.u_abo.first_pending == first_open || u_refm.alert_stuck) &&
      (first_open == '0 || !u_refm.alert_stuck) &&
      (u_refm.u_abo.state != 2'd1 || u_refm.u_abo.ref_first == '0) &&
      (u_refm.u_abo.state == 2'd1 || u_refm.u_abo.state == 2'd2 ||
       u_refm.u_abo.first_pending == '0) &&
      (u_refm.u_abo.first_pending & ~(u_refm.u_abo.served & owing)) == '0;

  f_window_pending :
  assert property (@(posedge clk) !rst_n || pending_ok);

  // REFabs the sequencer requests itself. They are taken from the ranks that
  // take a REFab first, never all of them, so the refresh owner keeps one,
  // and the first RFMs follow the order of the REFabs of the same alert. A
  // rank takes a REFab first only while it still owes its first RFM.
  logic [NUM_RANKS-1:0] own_set;
  logic [NUM_RANKS-1:0] first_set;
  logic [NUM_RANKS-1:0] owed_set;
  logic [    RANK_W:0] own_count;
  logic                own_ok;

  assign own_set   = u_refm.u_abo.ref_own;
  assign first_set = u_refm.u_abo.ref_first;
  assign owed_set  = u_refm.u_abo.first_pending;

  always_comb begin
    own_count = '0;
    for (int r = 0; r < NUM_RANKS; r++) own_count += (RANK_W + 1)'(own_set[r]);
  end

  assign own_ok = (own_set & ~first_set) == '0 && 32'(own_count) < NUM_RANKS &&
      (first_set & ~owed_set) == '0;

  f_window_own :
  assert property (@(posedge clk) !rst_n || own_ok);

  // Counter bounds for the debt induction
  // Without them the induction starts from a drain or a stuck-alert count
  // that never ends.
  localparam int unsigned RFM_BUSY = (T_RFM + 2 * PHASES - 2) / PHASES;
  localparam int unsigned REFI_MAX = (T_REFI > T_REFISB) ? T_REFI : T_REFISB;

  logic counters_ok;

  always_comb begin
    counters_ok = 1'b1;
    if (u_refm.u_abo.state == 2'd1 &&
        (u_refm.alert_stuck || u_refm.u_abo.drain_left == '0 ||
         u_refm.u_abo.drain_left >= CYC_W'(DRAIN))) begin
      counters_ok = 1'b0;
    end
    if (u_refm.u_abo.state == 2'd3 && u_refm.u_abo.stuck_count >= CYC_W'(ABO_STUCK)) begin
      counters_ok = 1'b0;
    end
    if (32'(u_refm.u_abo.rfm_wait) > RFM_BUSY) counters_ok = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (u_refm.u_abo.rfm_left[r] > 3'd4) counters_ok = 1'b0;
    end
  end

  f_debt_counters :
  assert property (@(posedge clk) !rst_n || counters_ok);

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_timer
    f_debt_timer :
    assert property (@(posedge clk) !rst_n ||
        32'(u_refm.g_rank[r].u_rank.elapsed) < REFI_MAX);
  end

endmodule
