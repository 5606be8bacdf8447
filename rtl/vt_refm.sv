// Refresh manager of one subchannel.
// Every rank has a refresh timer and a debt. Refreshes are pulled in while the
// rank has no queued entry, postponed while its traffic waits, and forced (ACT
// block and close) once the debt reaches the urgent level. Alert back-off runs in
// vt_refm_abo, which also holds a rank's refresh starts until its first RFM.
// In REFsb mode the refreshes owed after an alert's RFMs are paid as catch-up
// REFsb, which claim only their bank index and let latency-class reads go first.
// A critical debt is paid inside a recovery with REFab in both modes, because
// back-to-back alerts can leave room for only one refresh per RFM.
module vt_refm
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_RANKS     = 2,
    localparam int unsigned STATUS_DEBT_W = 4
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input  vt_cfg_t                                            cfg,
    // verilator lint_on UNUSEDSIGNAL
           vt_maint_if.refm                                    maint,
           vt_safe_if.refm                                     safe,
    input  logic                                               enable,
    input  logic                                               alert_n,
    input  logic            [NUM_RANKS-1:0]                    pd_state,
    input  logic            [NUM_RANKS-1:0]                    sr_state,
    output logic            [NUM_RANKS-1:0]                    ref_due,
    output logic            [NUM_RANKS-1:0]                    ref_pending,
    output logic                                               abo_active,
    output logic                                               alert_stuck,
    output logic                                               abo_event,
    output logic            [NUM_RANKS-1:0][STATUS_DEBT_W-1:0] ref_debt
);

  localparam int unsigned DEBT_W = 8;
  localparam int unsigned URGENT_MARGIN_AB = 2;
  localparam int unsigned URGENT_MARGIN_SB = 4;
  localparam int unsigned CRITICAL_MARGIN_AB = 1;
  localparam int unsigned CRITICAL_MARGIN_SB = 2;
  // 180 ns alert window at 2.5 ns per cycle
  localparam int unsigned ABO_WINDOW_CYC = 72;
  // Pick stages, scheduler output register and our own alert register
  localparam int unsigned ABO_PIPE_CYC = 5;
  localparam int unsigned CLOSE_W = TCK_W - PHASE_W + 2;

  // POSTPONE less a margin, never below one owed refresh
  function automatic logic signed [DEBT_W-1:0] postpone_less(logic [DEBT_W-1:0] postpone,
                                                             logic [DEBT_W-1:0] margin);
    if (postpone > margin) return postpone - margin;
    return DEBT_W'(1);
  endfunction

  typedef enum logic [1:0] {
    CLASS_NONE   = 2'd0,
    CLASS_PULL   = 2'd1,
    CLASS_DUE    = 2'd2,
    CLASS_URGENT = 2'd3
  } vt_ref_class_e;

  logic signed   [   DEBT_W-1:0]             urgent_level;
  logic          [   DEBT_W-1:0]             urgent_margin;
  logic signed   [   DEBT_W-1:0]             critical_level;
  logic          [   DEBT_W-1:0]             critical_margin;
  logic signed   [   DEBT_W-1:0]             pullin_floor;
  logic          [    CYC_W-1:0]             interval;
  logic          [  CLOSE_W-1:0]             window_spent;
  logic          [    CYC_W-1:0]             drain_budget;
  logic          [    CYC_W-1:0]             drain_len;

  logic          [NUM_RANKS-1:0][DEBT_W-1:0] debt;
  logic          [NUM_RANKS-1:0][  BA_W-1:0] sb_bank;
  logic          [NUM_RANKS-1:0]             refresh_issued;
  logic                                      refab_issued;
  logic                                      refsb_mode_q;
  logic                                      mode_change;
  logic          [NUM_RANKS-1:0]             due;
  logic          [NUM_RANKS-1:0]             urgent;
  logic          [NUM_RANKS-1:0]             pull;
  logic          [NUM_RANKS-1:0]             want;
  logic          [NUM_RANKS-1:0]             claim;
  logic          [NUM_RANKS-1:0]             catch_up_q;
  logic          [NUM_RANKS-1:0]             catch_up;
  logic          [NUM_RANKS-1:0]             lat_first;
  logic          [NUM_RANKS-1:0]             critical;
  logic          [NUM_RANKS-1:0]             ref_critical;
  logic          [NUM_RANKS-1:0]             wanted;
  logic          [NUM_RANKS-1:0]             lat_passed_q;
  vt_ref_class_e [NUM_RANKS-1:0]             rank_class;
  vt_ref_class_e                             pick_class;
  logic          [   RANK_W-1:0]             pick;
  logic          [   RANK_W-1:0]             prefer;
  logic          [   RANK_W-1:0]             candidate;

  logic                                      abo_gate;
  logic          [NUM_RANKS-1:0]             abo_close;
  logic          [NUM_RANKS-1:0]             refresh_hold;
  logic          [NUM_RANKS-1:0]             served;
  logic                                      refresh_due_served;

  // Thresholds from the configuration, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_level <= DEBT_W'(1);
      critical_level <= DEBT_W'(1);
      pullin_floor <= '0;
      window_spent    <= '0;
      drain_budget <= '0;
      drain_len    <= '0;
    end else begin
      pullin_floor   <= -DEBT_W'(cfg.ref_pullin);
      urgent_level   <= postpone_less(DEBT_W'(cfg.ref_postpone), urgent_margin);
      critical_level <= postpone_less(DEBT_W'(cfg.ref_postpone), critical_margin);

      // Drain window cut so that alert latency, the last WR recovery and tRP fit the window
      window_spent <= CLOSE_W'((cfg.timing.t_wrp + TCK_W'(PHASES - 1)) >> PHASE_W) +
                   CLOSE_W'((cfg.timing.t_rp + TCK_W'(PHASES - 1)) >> PHASE_W) +
                   CLOSE_W'(cfg.alert_lat) + CLOSE_W'(ABO_PIPE_CYC);
      if (window_spent >= CLOSE_W'(ABO_WINDOW_CYC)) begin
        drain_budget <= '0;
      end else begin
        drain_budget <= CYC_W'(CLOSE_W'(ABO_WINDOW_CYC) - window_spent);
      end
      drain_len <= (cfg.abo_drain_cyc < drain_budget) ? cfg.abo_drain_cyc : drain_budget;
    end
  end

  // Mode seen last cycle, to rescale the debts on a change
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refsb_mode_q <= 1'b0;
    end else begin
      refsb_mode_q <= cfg.refsb_mode;
    end
  end

  assign mode_change = cfg.refsb_mode != refsb_mode_q;
  assign urgent_margin = DEBT_W'(cfg.refsb_mode ? URGENT_MARGIN_SB : URGENT_MARGIN_AB);
  assign critical_margin = DEBT_W'(cfg.refsb_mode ? CRITICAL_MARGIN_SB : CRITICAL_MARGIN_AB);
  assign interval = cfg.refsb_mode ? cfg.timing.t_refisb_cyc : cfg.timing.t_refi_cyc;

  // Per-rank timers and debts
  assign refab_issued = maint.row_issued.cmd == ROW_REFAB;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    assign refresh_issued[r] = maint.row_issued.valid &&
        (maint.row_issued.cmd == ROW_REFAB || maint.row_issued.cmd == ROW_REFSB) &&
        maint.row_issued.rank == RANK_W'(r);

    vt_refm_rank #(
        .DEBT_W(DEBT_W)
    ) u_rank (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (enable),
        .interval      (interval),
        .refsb_mode    (cfg.refsb_mode),
        .mode_change   (mode_change),
        .self_refresh  (sr_state[r]),
        .refresh_issued(refresh_issued[r]),
        .refab_issued  (refab_issued),
        .debt          (debt[r]),
        .sb_bank       (sb_bank[r])
    );

    assign due[r] = $signed(debt[r]) >= $signed(DEBT_W'(1));
    assign urgent[r] = $signed(debt[r]) >= $signed(urgent_level);
    assign critical[r] = $signed(debt[r]) >= $signed(critical_level);
    assign ref_critical[r] = enable && critical[r] && !pd_state[r] && !sr_state[r] &&
        !maint.commit_hold;
    assign pull[r] = !maint.rank_demand[r] && $signed(debt[r]) > $signed(pullin_floor);

    // Catch-up from the alert until the debt is paid
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        catch_up_q[r] <= 1'b0;
      end else if (!enable || !cfg.refsb_mode || mode_change || !due[r]) begin
        catch_up_q[r] <= 1'b0;
      end else if (abo_active) begin
        catch_up_q[r] <= served[r];
      end
    end
    assign catch_up[r] = catch_up_q[r] && due[r];

    // Latency-class reads waiting on the next bank index go first while the debt
    // is below the critical level. Once the index has been free of them, reads
    // arriving later do not hold this REFsb.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lat_passed_q[r] <= 1'b0;
      end else if (!catch_up[r] || refresh_issued[r]) begin
        lat_passed_q[r] <= 1'b0;
      end else if (!abo_active && !maint.lat_wait[r][sb_bank[r]]) begin
        lat_passed_q[r] <= 1'b1;
      end
    end

    assign lat_first[r] = catch_up[r] && !abo_active && !critical[r] && !lat_passed_q[r] &&
        maint.lat_wait[r][sb_bank[r]];

    // During a recovery only a critical refresh goes, and pull-ins stop in
    // timing-safe mode. No refresh for a rank in power-down or self-refresh;
    // vt_pwr wakes one that owes it.
    always_comb begin
      if (abo_active) wanted[r] = critical[r];
      else wanted[r] = due[r] || (pull[r] && safe.state == SAFE_OFF);
    end

    assign want[r] = enable && !pd_state[r] && !sr_state[r] && !refresh_hold[r] &&
        !refresh_issued[r] && !lat_first[r] && wanted[r];

    always_comb begin
      if (urgent[r] || catch_up[r] || abo_active) rank_class[r] = CLASS_URGENT;
      else if (due[r]) rank_class[r] = CLASS_DUE;
      else rank_class[r] = CLASS_PULL;
    end

    assign ref_due[r]     = enable && due[r];
    assign ref_pending[r] = enable && (due[r] || pull[r]);

    // Status shows the refreshes owed, clamped to the field
    always_comb begin
      if ($signed(debt[r]) <= 0) ref_debt[r] = '0;
      else if ($signed(debt[r]) >= $signed(DEBT_W'({STATUS_DEBT_W{1'b1}}))) ref_debt[r] = '1;
      else ref_debt[r] = STATUS_DEBT_W'(debt[r]);
    end
  end

  // One request: urgent before due before pull-in, alternating ranks on a tie
  always_comb begin
    pick       = prefer;
    pick_class = CLASS_NONE;
    for (int i = NUM_RANKS - 1; i >= 0; i--) begin
      candidate = RANK_W'(prefer + RANK_W'(i));
      if (want[candidate] && rank_class[candidate] >= pick_class) begin
        pick       = candidate;
        pick_class = rank_class[candidate];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer <= '0;
    end else if (NUM_RANKS > 1 && |refresh_issued) begin
      prefer <= RANK_W'(maint.row_issued.rank + 1'b1);
    end
  end

  // A timing commit holds the request until its set is applied. The debt keeps
  // counting meanwhile, so an owed refresh goes right after the commit.
  // While the timing-safe windows run they own the refresh request and claims
  logic window_active;
  vt_maint_req_t window_req;
  logic [NUM_RANKS-1:0] window_claim;

  vt_refm_window #(
      .NUM_RANKS(NUM_RANKS)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .safe      (safe),
      .row_issued(maint.row_issued),
      .abo_hold  (|refresh_hold),
      .active    (window_active),
      .req       (window_req),
      .claim     (window_claim)
  );

  always_comb begin
    maint.ref_req         = '0;
    maint.ref_req.valid   = pick_class != CLASS_NONE && !maint.commit_hold;
    maint.ref_req.slot    = MAINT_ROW;
    maint.ref_req.row_cmd = (cfg.refsb_mode && !abo_active) ? ROW_REFSB : ROW_REFAB;
    maint.ref_req.rank    = pick;
    maint.ref_req.bank    = sb_bank[pick];
    maint.ref_urgent      = pick_class == CLASS_URGENT && !maint.commit_hold;
    if (window_active) begin
      maint.ref_req    = window_req;
      maint.ref_urgent = window_req.valid;
    end
  end

  // Claim a rank when the refresh must close it: always when urgent, otherwise
  // only for the picked rank while it is idle or already closed. A catch-up
  // REFsb makes no claim, so the scheduler closes only its bank index.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_claim
    assign claim[r] = want[r] && (abo_active || !catch_up[r]) &&
        (urgent[r] || abo_active ||
         (pick == RANK_W'(r) && (!maint.rank_demand[r] || maint.rank_closed[r])));
  end
  assign maint.ref_block_act = window_active ? window_claim : claim;
  assign maint.ref_close     = window_active ? window_claim : claim;

  // Alert back-off. A critical refresh at the end of the RFMs goes before ACTs
  // resume, and the rest is paid after them (as catch-up in REFsb mode). In
  // timing-safe mode the REF windows pay the debt, so recovery does not wait for it.
  assign refresh_due_served  = |(ref_critical & served & ~sr_state) && !window_active;

  vt_refm_abo #(
      .NUM_RANKS(NUM_RANKS)
  ) u_abo (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .alert_n     (alert_n),
      .drain_len   (drain_len),
      .stuck_cyc   (cfg.abo_stuck_cyc),
      .t_rfm       (cfg.timing.t_rfm),
      .t_rfc       (cfg.timing.t_rfc),
      .t_rfcsb     (cfg.timing.t_rfcsb),
      .rfm_count   (cfg.rfm_count),
      .power_down  (pd_state),
      .self_refresh(sr_state),
      .refresh_due (refresh_due_served),
      .ref_critical(ref_critical),
      .rfm_issued  (maint.row_issued.valid && maint.row_issued.cmd == ROW_RFMAB),
      .refab_issued(maint.row_issued.valid && maint.row_issued.cmd == ROW_REFAB),
      .refsb_issued(maint.row_issued.valid && maint.row_issued.cmd == ROW_REFSB),
      .issued_rank (maint.row_issued.rank),
      .issued_phase(maint.row_issued.phase),
      .abo_req     (maint.abo_req),
      .active      (abo_active),
      .gate        (abo_gate),
      .close       (abo_close),
      .col_allow   (maint.abo_col_allow),
      .refresh_hold(refresh_hold),
      .served      (served),
      .alert_stuck (alert_stuck),
      .abo_event   (abo_event)
  );

  assign maint.abo_block_act = {NUM_RANKS{abo_gate}};
  assign maint.abo_close     = abo_close;

endmodule
