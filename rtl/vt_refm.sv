// Refresh manager of one subchannel.
// Every rank has a refresh timer and a debt. Refreshes are pulled in while the
// rank has no queued entry. Under traffic a due refresh waits for the soft level
// and then once for the latency-class reads that hold its rank (REFab) or bank
// index (REFsb) at that point, and the urgent level forces it without waiting.
// Both levels sit low enough that the ticks of one alert recovery cannot take
// the debt to the critical level. Alert back-off runs in vt_refm_abo, which also
// holds a rank's refresh starts until its first RFM. In REFsb mode a soft
// refresh and the refreshes owed after an alert's RFMs close only their bank
// index, and a critical debt is paid inside a recovery with REFab in both
// modes. Each rank follows a change of REFSB_MODE on its own, once it has paid
// its debt in the old mode as soft refreshes (see vt_refm_rank).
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
  localparam int unsigned CRITICAL_MARGIN_AB = 1;
  localparam int unsigned CRITICAL_MARGIN_SB = 2;
  // The REFsb soft level sits two refreshes below the urgent level
  localparam int unsigned SOFT_MARGIN = 2;
  // Interval ticks that one recovery may span, counted up to SPAN_MAX
  localparam int unsigned SPAN_MAX = 7;
  localparam int unsigned SPAN_W = $clog2(SPAN_MAX + 1);
  localparam int unsigned MULT_W = CYC_W + SPAN_W;
  // 180 ns alert window at 2.5 ns per cycle
  localparam int unsigned ABO_WINDOW_CYC = 72;
  // ACTs already past the pick still reach the device up to four cycles after
  // the alert at our input, so the drain loses five cycles of the window
  localparam int unsigned ABO_PIPE_CYC = 5;
  // A column command reaches the slot outputs three cycles after its stage 1
  // pick, so the drain stops picking columns three cycles before its end
  localparam int unsigned COL_PIPE_CYC = 3;
  localparam int unsigned CLOSE_W = TCK_W - PHASE_W + 2;

  // POSTPONE less a margin, never below one owed refresh
  function automatic logic signed [DEBT_W-1:0] postpone_less(logic [DEBT_W-1:0] postpone,
                                                             logic [DEBT_W-1:0] margin);
    logic signed [DEBT_W-1:0] limit;
    if (postpone > margin) begin
      limit = postpone - margin;
    end else begin
      limit = DEBT_W'(1);
    end
    return limit;
  endfunction

  typedef enum logic [1:0] {
    CLASS_PULL   = 2'd0,
    CLASS_DUE    = 2'd1,
    CLASS_URGENT = 2'd2
  } vt_ref_class_e;

  logic          [   MULT_W-1:0]             rfm_cyc;
  logic          [   MULT_W-1:0]             rfm_span;
  logic          [   MULT_W-1:0]             recovery_cyc;
  logic          [   SPAN_W-1:0]             span_ab;
  logic          [   SPAN_W-1:0]             span_sb;
  logic signed   [   DEBT_W-1:0]             soft_sb;
  logic signed   [   DEBT_W-1:0]             urgent_ab;
  logic signed   [   DEBT_W-1:0]             urgent_sb;
  logic signed   [   DEBT_W-1:0]             critical_ab;
  logic signed   [   DEBT_W-1:0]             critical_sb;
  logic signed   [   DEBT_W-1:0]             floor_level;
  logic          [  CLOSE_W-1:0]             window_spent;
  logic          [    CYC_W-1:0]             drain_budget;
  logic          [    CYC_W-1:0]             drain_cyc;
  logic          [    CYC_W-1:0]             drain_len;
  logic          [    CYC_W-1:0]             drive_len;

  logic          [NUM_RANKS-1:0][DEBT_W-1:0] debt;
  logic          [NUM_RANKS-1:0][  BA_W-1:0] sb_bank;
  logic          [NUM_RANKS-1:0]             refresh_issued;
  logic                                      refab_issued;
  logic                                      refsb_mode;
  logic          [NUM_RANKS-1:0]             rank_refsb;
  logic          [NUM_RANKS-1:0]             due;
  logic          [NUM_RANKS-1:0]             soft_due;
  logic          [NUM_RANKS-1:0]             light;
  logic          [NUM_RANKS-1:0]             urgent;
  logic          [NUM_RANKS-1:0]             pull;
  logic          [NUM_RANKS-1:0]             ready;
  logic          [NUM_RANKS-1:0]             want;
  logic          [NUM_RANKS-1:0]             claim;
  logic          [NUM_RANKS-1:0]             catch_up_q;
  logic          [NUM_RANKS-1:0]             catch_up;
  logic          [NUM_RANKS-1:0]             lat_free;
  logic          [NUM_RANKS-1:0]             lat_held;
  logic          [NUM_RANKS-1:0]             lat_hold;
  logic          [NUM_RANKS-1:0]             critical;
  logic          [NUM_RANKS-1:0]             above_floor;
  logic          [NUM_RANKS-1:0]             srx_owed;
  logic          [NUM_RANKS-1:0]             ref_critical;
  logic          [NUM_RANKS-1:0]             wanted;
  logic          [NUM_RANKS-1:0]             owed;
  logic                                      safe_off;
  logic          [NUM_RANKS-1:0]             power_down;
  logic          [NUM_RANKS-1:0]             self_refresh;
  vt_ref_class_e [NUM_RANKS-1:0]             rank_class;
  logic                                      refresh_now;
  logic          [   RANK_W-1:0]             pick;
  logic                                      req_valid;
  logic                                      req_urgent;
  logic          [   RANK_W-1:0]             req_rank;

  logic                                      abo_gate;
  logic          [NUM_RANKS-1:0]             abo_close;
  logic          [NUM_RANKS-1:0]             refresh_hold;
  logic          [NUM_RANKS-1:0]             first_hold;
  // verilator lint_off UNUSEDSIGNAL
  // Only the pick between two ranks reads it
  logic          [NUM_RANKS-1:0]             refresh_first;
  // verilator lint_on UNUSEDSIGNAL
  logic          [NUM_RANKS-1:0]             alert_hold;
  logic          [   RANK_W-1:0]             refresh_prefer;
  logic          [NUM_RANKS-1:0]             refresh_own;
  logic          [NUM_RANKS-1:0]             own_issued;
  logic                                      alert_stop;
  logic          [NUM_RANKS-1:0]             served;
  logic                                      refresh_due_served;

  // Interval ticks that one recovery can span
  // A recovery lasts 72 + N * (ceil(T_RFM / 8) + 1) + NUM_RANKS - 1 cycles, and
  // H is the least k with k intervals at least that long. Both steps are
  // registered, because these registers change only at a commit.
  function automatic logic [SPAN_W-1:0] span_of(logic [MULT_W-1:0] length,
                                                logic [CYC_W-1:0] interval);
    logic [SPAN_W-1:0] span;
    span = SPAN_W'(1);
    for (int unsigned k = 1; k < SPAN_MAX; k++) begin
      if (MULT_W'(interval) * MULT_W'(k) < length) span = span + 1'b1;
    end
    return span;
  endfunction

  assign rfm_cyc = ((MULT_W'(cfg.timing.t_rfm) + MULT_W'(PHASES - 1)) >> PHASE_W) + 1'b1;

  always_comb begin
    unique case (cfg.rfm_count)
      2'd0:    rfm_span = rfm_cyc;
      2'd1:    rfm_span = rfm_cyc << 1;
      default: rfm_span = rfm_cyc << 2;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovery_cyc <= '0;
      span_ab      <= SPAN_W'(1);
      span_sb      <= SPAN_W'(1);
    end else begin
      recovery_cyc <= MULT_W'(ABO_WINDOW_CYC + NUM_RANKS - 1) + rfm_span;
      span_ab      <= span_of(recovery_cyc, cfg.timing.t_refi_cyc);
      span_sb      <= span_of(recovery_cyc, cfg.timing.t_refisb_cyc);
    end
  end

  // Refresh mode and debt levels
  // Every output to the scheduler must stay clear of cfg, so we keep our own
  // copy of REFSB_MODE as the ranks' target mode, one cycle after the write.
  // The ranks compare their next debt with the levels of their next mode.
  // Urgent is C - H, so a recovery that starts below it ends below C. In REFsb
  // mode the soft level is two refreshes lower. A REFab closes the whole rank
  // at any level, so in REFab mode the soft level is the urgent level.
  assign critical_ab = postpone_less(DEBT_W'(cfg.ref_postpone), DEBT_W'(CRITICAL_MARGIN_AB));
  assign critical_sb = postpone_less(DEBT_W'(cfg.ref_postpone), DEBT_W'(CRITICAL_MARGIN_SB));
  assign urgent_ab = postpone_less(
      DEBT_W'(cfg.ref_postpone), DEBT_W'(CRITICAL_MARGIN_AB) + DEBT_W'(span_ab)
  );
  assign urgent_sb = postpone_less(
      DEBT_W'(cfg.ref_postpone), DEBT_W'(CRITICAL_MARGIN_SB) + DEBT_W'(span_sb)
  );
  assign soft_sb = postpone_less(
      DEBT_W'(cfg.ref_postpone), DEBT_W'(CRITICAL_MARGIN_SB + SOFT_MARGIN) + DEBT_W'(span_sb)
  );
  assign floor_level = -DEBT_W'(cfg.ref_pullin);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refsb_mode   <= 1'b0;
      window_spent <= '0;
      drain_budget <= '0;
      drain_len    <= '0;
      drive_len    <= '0;
    end else begin
      refsb_mode <= cfg.refsb_mode;

      // Drain window cut so that alert latency, the last WR recovery and tRP fit the
      // window. drive_len counts the cycles in which columns may be driven and
      // drain_len those in which they are still picked.
      window_spent <= CLOSE_W'((cfg.timing.t_wrp + TCK_W'(PHASES - 1)) >> PHASE_W) +
                      CLOSE_W'((cfg.timing.t_rp + TCK_W'(PHASES - 1)) >> PHASE_W) +
                      CLOSE_W'(cfg.alert_lat) + CLOSE_W'(ABO_PIPE_CYC);
      if (window_spent >= CLOSE_W'(ABO_WINDOW_CYC)) begin
        drain_budget <= '0;
      end else begin
        drain_budget <= CYC_W'(CLOSE_W'(ABO_WINDOW_CYC) - window_spent);
      end
      if (drain_cyc > CYC_W'(COL_PIPE_CYC)) begin
        drain_len <= drain_cyc - CYC_W'(COL_PIPE_CYC);
      end else begin
        drain_len <= '0;
      end
      drive_len <= drain_cyc;
    end
  end

  assign drain_cyc = (cfg.abo_drain_cyc < drain_budget) ? cfg.abo_drain_cyc : drain_budget;

  // Power states, followed from the issued commands
  // vt_pwr changes pd_state and sr_state only on an issued PDE, SRE, PDX or SRX,
  // so we keep our own copy from those commands. It keeps pd_state and sr_state
  // off the request paths, and the bound checker compares the two every cycle.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_power
    logic issued;

    assign issued = maint.row_issued.valid && maint.row_issued.rank == RANK_W'(r);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        power_down[r]   <= 1'b0;
        self_refresh[r] <= 1'b0;
      end else if (issued && maint.row_issued.cmd == ROW_PDE) begin
        power_down[r]   <= 1'b1;
        self_refresh[r] <= 1'b0;
      end else if (issued && maint.row_issued.cmd == ROW_SRE) begin
        power_down[r]   <= 1'b0;
        self_refresh[r] <= 1'b1;
      end else begin
        power_down[r]   <= pd_state[r] && !(issued && maint.row_issued.cmd == ROW_PDX);
        self_refresh[r] <= sr_state[r] && !(issued && maint.row_issued.cmd == ROW_SRX);
      end
    end
  end

  // Per-rank timers and debts
  assign refresh_now  = maint.row_issued.valid &&
      (maint.row_issued.cmd == ROW_REFAB || maint.row_issued.cmd == ROW_REFSB);
  assign refab_issued = maint.row_issued.valid && maint.row_issued.cmd == ROW_REFAB;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    assign refresh_issued[r] = refresh_now && maint.row_issued.rank == RANK_W'(r);

    vt_refm_rank #(
        .DEBT_W(DEBT_W)
    ) u_rank (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (enable),
        .t_refi        (cfg.timing.t_refi_cyc),
        .t_refisb      (cfg.timing.t_refisb_cyc),
        .target_mode   (refsb_mode),
        .target_next   (cfg.refsb_mode),
        .self_refresh  (self_refresh[r]),
        .refresh_issued(refresh_issued[r]),
        .refab_issued  (refab_issued),
        .issued_bank   (maint.row_issued.bank),
        .lat_bank      (maint.lat_bank[r]),
        .lat_left      (maint.lat_left[r]),
        .hold_wanted   (wanted[r] && !lat_free[r]),
        .requested     (ready[r]),
        .soft_sb       (soft_sb),
        .urgent_ab     (urgent_ab),
        .urgent_sb     (urgent_sb),
        .critical_ab   (critical_ab),
        .critical_sb   (critical_sb),
        .floor_level   (floor_level),
        .refsb_mode    (rank_refsb[r]),
        .debt          (debt[r]),
        .due           (due[r]),
        .soft_due      (soft_due[r]),
        .urgent        (urgent[r]),
        .critical      (critical[r]),
        .above_floor   (above_floor[r]),
        .srx_owed      (srx_owed[r]),
        .sb_bank       (sb_bank[r]),
        .lat_held      (lat_held[r])
    );

    assign ref_critical[r] = enable && critical[r] && !power_down[r] && !self_refresh[r] &&
        !maint.commit_hold;
    assign pull[r] = !maint.rank_demand[r] && above_floor[r];

    // Catch-up from the alert until the debt is paid, ahead of a mode change too
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        catch_up_q[r] <= 1'b0;
      end else if (!enable || !rank_refsb[r] || !due[r]) begin
        catch_up_q[r] <= 1'b0;
      end else if (abo_active) begin
        catch_up_q[r] <= served[r];
      end
    end
    assign catch_up[r] = catch_up_q[r] && due[r];

    // Latency-class hold
    // Below the urgent level a refresh waits once for the holders of its rank
    // or bank index, the debt ahead of a mode change included. Urgent and
    // critical refreshes, the refresh owed at SRX and refreshes inside a
    // recovery never wait. Every term is a register, to keep lat_bank off the
    // request path.
    assign lat_free[r] = urgent[r] || critical[r] || srx_owed[r] || abo_active;
    assign lat_hold[r] = !lat_free[r] && lat_held[r];

    // In REFsb mode a soft refresh closes only its bank index, like a catch-up REFsb
    assign light[r] = catch_up[r] || (rank_refsb[r] && soft_due[r] && !urgent[r]);

    // During a recovery only a critical refresh goes, and pull-ins stop in
    // timing-safe mode. No refresh for a rank in power-down or self-refresh;
    // vt_pwr wakes one that owes it.
    // Below the soft level a due refresh is not requested while the rank has
    // queued entries. Once an urgent REFab has closed the rank, any request
    // would be paid at once, and the whole debt would go back to back ahead of
    // the waiting traffic. The refresh owed at SRX still goes, because the rank
    // leaves self-refresh closed, and so does the debt ahead of a mode change,
    // which the rank flags as soft.
    assign owed[r] = abo_active ? critical[r] :
        (urgent[r] || catch_up[r] || soft_due[r] || (srx_owed[r] && due[r]) ||
         (due[r] && !maint.rank_demand[r]));
    assign wanted[r] = owed[r] || (!abo_active && pull[r] && safe_off);

    // The pick goes by ready, and enable gates only the request and claims, so
    // enable stays off the path through the pick to the rank's command type
    assign ready[r] = !power_down[r] && !self_refresh[r] && !first_hold[r] && !lat_hold[r] &&
        wanted[r];
    assign want[r] = enable && ready[r];

    // The refresh owed at SRX is urgent too, so the scheduler never holds it
    // for a latency-class read
    always_comb begin
      if (urgent[r] || catch_up[r] || soft_due[r] || (srx_owed[r] && due[r]) || abo_active)
        rank_class[r] = CLASS_URGENT;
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

  assign safe_off   = safe.state == SAFE_OFF;

  // One request: urgent before due before pull-in, alternating ranks on a tie.
  // The class order depends on registers only, so the wants come in last.
  // A refresh that a new alert puts ahead of a rank's first RFM goes first.
  // The other rank may want one too while still in the tRFM of its last RFM,
  // and waiting for it would push the first RFM past the 180 ns window.
  // A refresh that we requested drops our request in the cycle it issues, and
  // the other rank's request follows a cycle later, so row_issued only gates
  // the valid and stays off the pick. A REFab that the sequencer requested
  // for another rank leaves ours up.
  assign own_issued = refresh_issued & ~refresh_own;

  if (NUM_RANKS == 1) begin : g_pick_one
    assign pick           = '0;
    assign req_rank       = '0;
    assign req_valid      = want[0] && !own_issued[0];
    assign refresh_prefer = '0;
  end else begin : g_pick_two
    logic [RANK_W-1:0] prefer;
    logic [RANK_W-1:0] other;
    logic              keep_prefer;
    logic [RANK_W-1:0] pick_both;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        prefer <= '0;
      end else if (|refresh_issued) begin
        prefer <= maint.row_issued.rank ^ 1'b1;
      end
    end

    // With both ranks ready the preferred rank keeps the pick when it takes its
    // refresh first, or when neither does and its class is no lower. The ready
    // bits carry the latency-class reads of this cycle, so they only select.
    assign other = prefer ^ 1'b1;
    assign keep_prefer = refresh_first[prefer] ||
        (!refresh_first[other] && rank_class[prefer] >= rank_class[other]);
    assign pick_both = keep_prefer ? prefer : other;

    always_comb begin
      unique case (ready)
        2'b11:   pick = pick_both;
        2'b10:   pick = RANK_W'(1);
        2'b01:   pick = RANK_W'(0);
        default: pick = prefer;
      endcase
    end

    assign req_rank  = pick;
    assign req_valid = |want && own_issued == '0;
    // With every rank owed a REFab first, the pick is prefer
    assign refresh_prefer = prefer;
  end
  assign req_urgent = req_valid && rank_class[req_rank] == CLASS_URGENT;

  // A new alert stops the request at once, even one for a rank that takes its
  // refresh first, which then goes a cycle later. The claims follow a cycle
  // later too, when the first-RFM holds are in place. That is harmless because
  // a claim raised before the alert has already stopped ACTs and columns there.
  assign alert_stop = !alert_n && |alert_hold;

  // While the timing-safe windows run they own the refresh request and claims,
  // except in a recovery while the window has no command ready. A critical rank
  // then takes its REFab from us, ahead of its next RFM or, after a new alert,
  // ahead of its first. The next REF window could come too late for either.
  logic window_active;
  vt_maint_req_t window_req;
  logic [NUM_RANKS-1:0] window_claim;
  vt_maint_req_t own_req;
  logic own_urgent;
  logic own_first;
  logic window_turn;
  logic [NUM_RANKS-1:0] ref_claim;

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

  // A timing commit holds the request until its set is applied. The debt keeps
  // counting meanwhile, so an owed refresh goes right after the commit.
  always_comb begin
    own_req         = '0;
    own_req.valid   = req_valid && !alert_stop && !maint.commit_hold;
    own_req.slot    = MAINT_ROW;
    own_req.row_cmd = (rank_refsb[req_rank] && !abo_active) ? ROW_REFSB : ROW_REFAB;
    own_req.rank    = req_rank;
    own_req.bank    = sb_bank[req_rank];
  end
  assign own_urgent  = req_urgent && !alert_stop && !maint.commit_hold;

  // The window takes the request outside a recovery, and inside one only while
  // its own request is valid. That valid comes late, from the issued RFMab
  // through the sequencer's refresh holds, so each output takes it last.
  assign own_first   = !window_active || abo_active;
  assign window_turn = window_active && (!abo_active || window_req.valid);

  always_comb begin
    maint.ref_req       = window_turn ? window_req : own_req;
    maint.ref_req.valid = (own_first && own_req.valid) || (window_active && window_req.valid);
  end
  assign maint.ref_urgent = (own_first && own_urgent) || (window_active && window_req.valid);

  // Claim a rank when the refresh must close it: always when urgent, otherwise
  // only for the requested rank. A catch-up or soft REFsb makes no claim, so the
  // scheduler closes only its bank index.
  // A claim stays up in the cycle its refresh issues, which costs nothing
  // because the rank is closed and busy with the refresh, and keeps the issue
  // off the claim path.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_claim
    assign claim[r] = want[r] && (abo_active || !light[r]) &&
        (urgent[r] || abo_active || pick == RANK_W'(r));
  end

  // The window's request is valid only while it claims every rank, so in a
  // recovery its claims and ours are simply joined and need no valid
  always_comb begin
    if (!window_active) ref_claim = claim;
    else if (abo_active) ref_claim = window_claim | claim;
    else ref_claim = window_claim;
  end

  assign maint.ref_block_act = ref_claim;
  assign maint.ref_close     = ref_claim;

  // Alert back-off. A critical refresh at the end of the RFMs goes before ACTs
  // resume, and the rest is paid after them (as catch-up in REFsb mode, or by
  // the REF windows in timing-safe mode).
  assign refresh_due_served = |(ref_critical & served & ~self_refresh);

  vt_refm_abo #(
      .NUM_RANKS(NUM_RANKS)
  ) u_abo (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .alert_n       (alert_n),
      .drain_len     (drain_len),
      .drive_len     (drive_len),
      .stuck_cyc     (cfg.abo_stuck_cyc),
      .alert_lat     (cfg.alert_lat),
      .t_rfm         (cfg.timing.t_rfm),
      .t_rfc         (cfg.timing.t_rfc),
      .t_rfcsb       (cfg.timing.t_rfcsb),
      .rfm_count     (cfg.rfm_count),
      .power_down    (power_down),
      .self_refresh  (self_refresh),
      .refresh_due   (refresh_due_served),
      .critical      (critical),
      .ref_critical  (ref_critical),
      .refresh_prefer(refresh_prefer),
      .rfm_issued    (maint.row_issued.valid && maint.row_issued.cmd == ROW_RFMAB),
      .refab_issued  (refab_issued),
      .refsb_issued  (maint.row_issued.valid && maint.row_issued.cmd == ROW_REFSB),
      .issued_rank   (maint.row_issued.rank),
      .issued_phase  (maint.row_issued.phase),
      .abo_req       (maint.abo_req),
      .active        (abo_active),
      .gate          (abo_gate),
      .close         (abo_close),
      .col_allow     (maint.abo_col_allow),
      .col_drive     (maint.abo_col_drive),
      .refresh_hold  (refresh_hold),
      .first_hold    (first_hold),
      .refresh_first (refresh_first),
      .refresh_own   (refresh_own),
      .alert_hold    (alert_hold),
      .served        (served),
      .alert_stuck   (alert_stuck),
      .abo_event     (abo_event)
  );

  assign maint.abo_block_act = {NUM_RANKS{abo_gate}};
  assign maint.abo_close     = abo_close;

endmodule
