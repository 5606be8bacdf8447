// Alert back-off sequencer of one subchannel.
// A low alert_n blocks every ACT at once and starts a column drain window, after
// which every rank that was not in self-refresh is closed and gets the configured
// RFMab count, ranks interleaved. ACTs stay blocked until the last RFM's tRFM has
// passed, alert_n has been high since that RFM and refresh_due is low. An RFMab
// whose tRFM had not ended when the device drove ALERT_n, alert_lat cycles before
// we see it, counts as one of that rank's RFMs, and so does one issued since. A rank
// whose refresh is critical takes it ahead of its next RFM, so that back-to-back
// alerts cannot hold its refreshes off for longer than one RFM. When a new alert
// makes several ranks take a REFab first, we request all but one of them here and
// the refresh owner the last, so the REFabs can issue in consecutive cycles.
module vt_refm_abo
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          enable,
    input  logic                          alert_n,
    input  logic          [    CYC_W-1:0] drain_len,
    input  logic          [    CYC_W-1:0] drive_len,
    input  logic          [    CYC_W-1:0] stuck_cyc,
    input  logic          [          3:0] alert_lat,
    input  logic          [    TCK_W-1:0] t_rfm,
    input  logic          [          1:0] rfm_count,
    input  logic          [NUM_RANKS-1:0] power_down,
    input  logic          [NUM_RANKS-1:0] self_refresh,
    input  logic          [    TCK_W-1:0] t_rfc,
    input  logic          [    TCK_W-1:0] t_rfcsb,
    input  logic                          refresh_due,
    input  logic          [NUM_RANKS-1:0] critical,
    input  logic          [NUM_RANKS-1:0] ref_critical,
    input  logic          [   RANK_W-1:0] refresh_prefer,
    input  logic                          rfm_issued,
    input  logic                          refab_issued,
    input  logic                          refsb_issued,
    input  logic          [   RANK_W-1:0] issued_rank,
    input  logic          [  PHASE_W-1:0] issued_phase,
    output vt_maint_req_t                 abo_req,
    output logic                          active,
    output logic                          gate,
    output logic          [NUM_RANKS-1:0] close,
    output logic                          col_allow,
    output logic          [NUM_RANKS-1:0] col_drive,
    output logic          [NUM_RANKS-1:0] refresh_hold,
    output logic          [NUM_RANKS-1:0] first_hold,
    output logic          [NUM_RANKS-1:0] refresh_first,
    output logic          [NUM_RANKS-1:0] refresh_own,
    output logic          [NUM_RANKS-1:0] alert_hold,
    output logic          [NUM_RANKS-1:0] served,
    output logic                          alert_stuck,
    output logic                          abo_event
);

  localparam int unsigned RFM_LEFT_W = 3;
  localparam int unsigned RFM_WAIT_W = TCK_W - PHASE_W + 1;

  typedef enum logic [1:0] {
    ABO_IDLE  = 2'd0,
    ABO_DRAIN = 2'd1,
    ABO_RFM   = 2'd2,
    ABO_WAIT  = 2'd3
  } vt_abo_state_e;

  vt_abo_state_e                                  state;
  logic          [     CYC_W-1:0]                 drain_left;
  logic          [     CYC_W-1:0]                 stuck_count;
  logic          [RFM_WAIT_W-1:0]                 rfm_wait;
  logic          [ NUM_RANKS-1:0][RFM_LEFT_W-1:0] rfm_left;
  logic          [ NUM_RANKS-1:0]                 rfm_ready;
  logic          [ NUM_RANKS-1:0]                 first_ready;
  logic          [ NUM_RANKS-1:0]                 rfm_pick;
  logic          [    RANK_W-1:0]                 prefer;
  logic          [    RANK_W-1:0]                 target;
  logic          [RFM_LEFT_W-1:0]                 rfm_num;
  logic                                           high_since_rfm;
  logic                                           high_now;
  logic                                           alert_seen;
  logic                                           rfm_counted;
  logic          [ NUM_RANKS-1:0]                 rfm_issued_rank;
  logic                                           rfm_last;
  logic          [ NUM_RANKS-1:0][RFM_LEFT_W-1:0] rfm_left_next;
  logic          [ NUM_RANKS-1:0][RFM_LEFT_W-1:0] rfm_reload;
  logic          [ NUM_RANKS-1:0][RFM_LEFT_W-1:0] rfm_fresh;
  logic          [ NUM_RANKS-1:0]                 served_now;
  logic          [RFM_WAIT_W-1:0]                 rfm_wait_load;
  logic          [RFM_WAIT_W-1:0]                 busy_load;
  logic          [ NUM_RANKS-1:0][RFM_WAIT_W-1:0] busy_left;
  logic          [ NUM_RANKS-1:0]                 busy_rfm;
  logic          [ NUM_RANKS-1:0]                 refreshing;
  logic          [ NUM_RANKS-1:0][           3:0] credit_tail;
  logic          [ NUM_RANKS-1:0][           3:0] credit_prev;
  logic          [ NUM_RANKS-1:0]                 rfm_now;
  logic          [ NUM_RANKS-1:0]                 rfm_busy;
  logic          [ NUM_RANKS-1:0]                 credit_last;
  logic          [ NUM_RANKS-1:0][           1:0] credits;
  logic          [ NUM_RANKS-1:0]                 credited;
  logic          [ NUM_RANKS-1:0]                 credit_now;
  logic          [RFM_WAIT_W-1:0]                 run_left;
  logic          [ NUM_RANKS-1:0]                 first_pending;
  logic          [ NUM_RANKS-1:0]                 ref_first;
  logic          [ NUM_RANKS-1:0]                 ref_own;
  logic          [ NUM_RANKS-1:0]                 ref_first_next;
  logic          [ NUM_RANKS-1:0]                 ref_own_next;
  logic          [ NUM_RANKS-1:0]                 ref_own_ready;
  logic          [    RANK_W-1:0]                 own_rank;
  logic          [ NUM_RANKS-1:0]                 sooner;
  logic          [ NUM_RANKS-1:0]                 ref_first_now;
  logic          [ NUM_RANKS-1:0]                 ref_first_free;
  logic          [ NUM_RANKS-1:0]                 ref_issued_rank;
  logic                                           new_alert_wait;
  logic                                           col_open;
  logic          [     CYC_W-1:0]                 col_left;

  // RFM_COUNT 0: 1, 1: 2, 2 and 3: 4
  always_comb begin
    unique case (rfm_count)
      2'd0:    rfm_num = RFM_LEFT_W'(1);
      2'd1:    rfm_num = RFM_LEFT_W'(2);
      default: rfm_num = RFM_LEFT_W'(4);
    endcase
  end

  assign alert_seen = enable && !alert_n;
  assign high_now   = high_since_rfm || alert_n;

  // RFMs a new alert owes the given ranks, less the RFMabs credited to it
  function automatic logic [NUM_RANKS-1:0][RFM_LEFT_W-1:0] rfm_owed(
      logic [NUM_RANKS-1:0] ranks, logic [RFM_LEFT_W-1:0] count, logic [NUM_RANKS-1:0][1:0] done);
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfm_owed[r] = '0;
      if (ranks[r] && count > RFM_LEFT_W'(done[r])) rfm_owed[r] = count - RFM_LEFT_W'(done[r]);
    end
  endfunction

  // RFMs of a new alert and of a stuck repeat. A new alert after the last RFM
  // serves every rank not in self-refresh, like one from idle, so a rank whose
  // SRX was already picked when the first alert came is served too.
  assign served_now  = ~self_refresh;
  assign rfm_fresh   = rfm_owed(served_now, rfm_num, credits);
  assign rfm_reload  = rfm_owed(served, rfm_num, '0);

  // RFM issue bookkeeping
  assign rfm_counted = rfm_issued && (state == ABO_DRAIN || state == ABO_RFM);
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfm_issued_rank[r] = rfm_counted && issued_rank == RANK_W'(r);
      rfm_left_next[r]   = rfm_left[r];
      if (rfm_issued_rank[r] && rfm_left[r] != '0) rfm_left_next[r] = rfm_left[r] - 1'b1;
      // A self-refresh entry already past the pick when the alert came takes no RFM
      if (self_refresh[r]) rfm_left_next[r] = '0;
    end
  end
  assign rfm_last = rfm_left_next == '0;

  // tRFM of the RFM just issued, in cycles, from its phase
  assign rfm_wait_load = RFM_WAIT_W'(({1'b0, t_rfm} + TCK_W'(issued_phase) + TCK_W'(PHASES - 1)) >>
                                     PHASE_W);

  // Per-rank RFM and refresh timers, in cycles from the command's phase
  always_comb begin
    busy_load = rfm_wait_load;
    if (refab_issued) begin
      busy_load = RFM_WAIT_W'(({1'b0, t_rfc} + TCK_W'(issued_phase) + TCK_W'(PHASES - 1)) >> PHASE_W);
    end else if (refsb_issued) begin
      busy_load = RFM_WAIT_W'(({1'b0, t_rfcsb} + TCK_W'(issued_phase) + TCK_W'(PHASES - 1)) >>
                              PHASE_W);
    end
  end

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_busy
    assign ref_issued_rank[r] = (refab_issued || refsb_issued) && issued_rank == RANK_W'(r);

    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        busy_left[r] <= '0;
        busy_rfm[r]  <= 1'b0;
      end else if ((rfm_issued || refab_issued || refsb_issued) && issued_rank == RANK_W'(r)) begin
        busy_left[r] <= busy_load - 1'b1;
        busy_rfm[r]  <= rfm_issued;
      end else if (busy_left[r] != '0) begin
        busy_left[r] <= busy_left[r] - 1'b1;
      end
    end

    assign refreshing[r] = busy_left[r] != '0 && !busy_rfm[r];
  end

  // RFMab credits for a new alert
  // The device counts an RFMab whose tRFM had not ended when it drove ALERT_n,
  // alert_lat cycles before we see the alert, so a credit lasts for the tRFM
  // and alert_lat cycles after it. busy_left times the tRFM, and credit_tail
  // the cycles after it, which go on when a refresh reloads busy_left.
  // credit_prev keeps the tail of the RFMab before. With T_RFM at least
  // 8 * ALERT_LAT tCK that one has run out by the time a third RFMab issues.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_credit
    assign rfm_now[r]  = rfm_issued && issued_rank == RANK_W'(r);
    assign rfm_busy[r] = busy_rfm[r] && busy_left[r] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        credit_tail[r] <= '0;
        credit_prev[r] <= '0;
      end else begin
        if (rfm_now[r]) begin
          credit_tail[r] <= (rfm_wait_load <= RFM_WAIT_W'(1)) ? alert_lat : '0;
        end else if (rfm_busy[r] && busy_left[r] == RFM_WAIT_W'(1)) begin
          credit_tail[r] <= alert_lat;
        end else if (credit_tail[r] != '0) begin
          credit_tail[r] <= credit_tail[r] - 1'b1;
        end

        // The scheduler times tRFM in tCK, so the next RFMab can issue in the
        // last cycle of the one before, whose credit then runs alert_lat more
        if (rfm_now[r] && rfm_busy[r]) begin
          credit_prev[r] <= alert_lat;
        end else if (rfm_now[r]) begin
          credit_prev[r] <= (credit_tail[r] > 4'd1) ? credit_tail[r] - 1'b1 : '0;
        end else if (credit_prev[r] != '0) begin
          credit_prev[r] <= credit_prev[r] - 1'b1;
        end
      end
    end

    // An RFMab issued in the alert cycle counts too
    assign credit_last[r] = rfm_busy[r] || credit_tail[r] != '0;
    assign credited[r]    = credit_last[r] || credit_prev[r] != '0;
    assign credit_now[r]  = credited[r] || rfm_now[r];
    assign credits[r]     = 2'(credit_last[r]) + 2'(credit_prev[r] != '0) + 2'(rfm_now[r]);
  end

  // Rank whose RFM or refresh ends strictly first, for the order of first RFMs
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      sooner <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        sooner[r] <= 1'b1;
        for (int s = 0; s < NUM_RANKS; s++) begin
          if (s != r && busy_left[s] <= busy_left[r]) sooner[r] <= 1'b0;
        end
      end
    end
  end

  // Longest tRFM still to run, which the new alert's ACT block must cover
  always_comb begin
    run_left = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rfm_issued && issued_rank == RANK_W'(r)) begin
        if (rfm_wait_load > run_left) run_left = rfm_wait_load;
      end else if (busy_rfm[r] && busy_left[r] > run_left) begin
        run_left = busy_left[r];
      end
    end
  end

  // New alert after the last RFM. A rank whose refresh is critical, that is not
  // refreshing and has no RFMab credited takes one refresh before its first RFM.
  // An idle rank is closed, so its RFM still starts inside the window, and a
  // rank still in its last tRFM cannot meet the window in any case. Without
  // this, alerts that follow each other this closely would never let the rank
  // refresh.
  assign new_alert_wait = state == ABO_WAIT && high_since_rfm && !alert_n;

  // ref_first_free leaves out an RFMab issued in the alert cycle and a timing
  // commit. A refresh it releases cannot start before that tRFM or the end of
  // the commit, and both stay off the request path. A refresh issued in the
  // alert cycle is the one taken first, so it sets no ref_first, which would
  // otherwise wait for a refresh that no longer comes and hold the RFMs for ever.
  // A credited rank already has its first RFM, even once its tRFM is over.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      ref_first_free[r] = !self_refresh[r] && !power_down[r] && !refreshing[r] &&
          !credited[r] && critical[r];
      ref_first_now[r] = ref_first_free[r] && !rfm_now[r] && ref_critical[r];
    end
  end

  // REFabs taken first on our own request
  // With two or more such ranks the refresh owner keeps the one it would pick
  // anyway (refresh_prefer) and we take the rest. Serving them one after the
  // other through the refresh owner costs the issue cycle's drop and a new
  // request's latency per rank, and at the reset values the last rank's first
  // RFM then misses the 180 ns window.
  assign ref_first_next = ref_first_now & ~ref_issued_rank;

  always_comb begin
    ref_own_next = '0;
    if ((ref_first_next & (ref_first_next - 1'b1)) != '0) begin
      ref_own_next = ref_first_next;
      ref_own_next[refresh_prefer] = 1'b0;
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      state          <= ABO_IDLE;
      drain_left     <= '0;
      stuck_count    <= '0;
      rfm_wait       <= '0;
      rfm_left       <= '0;
      served         <= '0;
      prefer         <= '0;
      high_since_rfm <= 1'b0;
      alert_stuck    <= 1'b0;
      abo_event      <= 1'b0;
      first_pending  <= '0;
      ref_first      <= '0;
      ref_own        <= '0;
    end else begin
      abo_event <= 1'b0;
      if (rfm_wait != '0) rfm_wait <= rfm_wait - 1'b1;
      // A rank's first RFM ends its refresh taken first: an RFMab issued to
      // it (a window RFM of timing-safe mode, right after the alert) leaves
      // its refresh to the refresh owner, and our REFab request to the RFMs
      first_pending <= first_pending & ~rfm_issued_rank & ~self_refresh;
      ref_first     <= ref_first & ~ref_issued_rank & ~rfm_issued_rank & ~self_refresh;
      ref_own       <= ref_own & ~ref_issued_rank & ~rfm_issued_rank & ~self_refresh;

      unique case (state)
        ABO_IDLE: begin
          if (alert_seen) begin
            abo_event      <= 1'b1;
            served         <= served_now;
            high_since_rfm <= 1'b0;
            stuck_count    <= '0;
            first_pending  <= served_now & ~credit_now;
            ref_first      <= '0;
            ref_own        <= '0;
            rfm_left       <= rfm_fresh;
            if (run_left > rfm_wait) rfm_wait <= run_left;
            // Every served rank is inside an RFMab, or every rank is in
            // self-refresh, so no row is open and there is nothing to drain
            if (rfm_fresh == '0) begin
              state <= ABO_WAIT;
            end else if (drain_len > CYC_W'(1)) begin
              state      <= ABO_DRAIN;
              drain_left <= drain_len - 1'b1;
            end else begin
              state <= ABO_RFM;
            end
          end
        end

        // A window RFMab issued during the drain is one of the recovery's RFMs,
        // and it can be the last of them
        ABO_DRAIN: begin
          drain_left <= drain_left - 1'b1;
          rfm_left   <= rfm_left_next;
          if (rfm_last) begin
            state       <= ABO_WAIT;
            stuck_count <= '0;
          end else if (drain_left <= CYC_W'(1)) begin
            state <= ABO_RFM;
          end
        end

        ABO_RFM: begin
          rfm_left <= rfm_left_next;
          if (rfm_last) begin
            state       <= ABO_WAIT;
            stuck_count <= '0;
          end
        end

        ABO_WAIT: begin
          high_since_rfm <= high_now;
          if (new_alert_wait) begin
            abo_event      <= 1'b1;
            high_since_rfm <= 1'b0;
            stuck_count    <= '0;
            served         <= served_now;
            rfm_left       <= rfm_fresh;
            first_pending  <= served_now & ~credit_now;
            ref_first      <= ref_first_next;
            ref_own        <= ref_own_next;
            if (run_left > rfm_wait) rfm_wait <= run_left;
            if (rfm_fresh != '0) state <= ABO_RFM;
          end else if (!high_now) begin
            stuck_count <= stuck_count + 1'b1;
            if (stuck_count + 1'b1 >= stuck_cyc) begin
              alert_stuck <= 1'b1;
              rfm_left    <= rfm_reload;
              state       <= ABO_RFM;
            end
          end else if (rfm_wait == '0 && alert_n && !refresh_due) begin
            alert_stuck <= 1'b0;
            state       <= ABO_IDLE;
          end
        end

        default: state <= ABO_IDLE;
      endcase

      // Every RFM of the recovery restarts the wait for alert_n high and for its tRFM
      if (rfm_counted) begin
        high_since_rfm <= 1'b0;
        rfm_wait       <= rfm_wait_load;
        prefer         <= RANK_W'((NUM_RANKS > 1) ? (issued_rank ^ 1'b1) : 1'b0);
      end
    end
  end

  // RFM target: the preferred rank unless it is still waking or done. Ranks
  // still owed their first RFM go ahead of the rest. A rank whose RFMab was
  // running at the alert would otherwise take the request and hold it for the
  // rest of its tRFM, and the other ranks would miss the 180 ns window.
  // Among them the rank whose refresh or RFM ends first goes first, so that
  // the request does not wait out another rank's tRFC. A REFab issued as the
  // alert is seen counts here like one taken first.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfm_ready[r] = rfm_left[r] != '0 && !power_down[r] && !self_refresh[r] &&
          !rfm_issued_rank[r] && !ref_first[r] && !(ref_critical[r] && !first_pending[r]);
    end
    first_ready = rfm_ready & first_pending;
    if ((first_ready & sooner) != '0) begin
      rfm_pick = first_ready & sooner;
    end else if (first_ready != '0) begin
      rfm_pick = first_ready;
    end else begin
      rfm_pick = rfm_ready;
    end
    target = prefer;
    if (!rfm_pick[prefer]) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rfm_pick[r]) target = RANK_W'(r);
      end
    end
  end

  // Our REFab goes ahead of the RFMs, none of which can start before the
  // REFabs' tRFC anyway. The choice between them is registered, so row_issued
  // only drops the request.
  always_comb begin
    own_rank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (ref_own[r]) own_rank = RANK_W'(r);
    end
    ref_own_ready = ref_own & ref_critical & ~ref_issued_rank;
  end

  always_comb begin
    abo_req      = '0;
    abo_req.slot = MAINT_ROW;
    if (ref_own != '0) begin
      abo_req.valid   = state == ABO_RFM && ref_own_ready[own_rank];
      abo_req.row_cmd = ROW_REFAB;
      abo_req.rank    = own_rank;
    end else begin
      abo_req.valid   = state == ABO_RFM && |rfm_ready;
      abo_req.row_cmd = ROW_RFMAB;
      abo_req.rank    = target;
    end
  end

  // Column drive window
  // col_drive tells stage 3 whether a column it takes now may be driven in the
  // next cycle. The column of the alert cycle itself is already in the slot
  // register and goes even with no drain, because stopping it would need a
  // path from alert_n to the slot outputs. Only the alert cycle uses alert_n
  // directly, and the later cycles follow a registered count.
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      col_open <= 1'b0;
      col_left <= '0;
    end else if (state == ABO_IDLE) begin
      col_open <= drive_len > CYC_W'(2) && rfm_fresh != '0;
      col_left <= (drive_len > CYC_W'(3) && rfm_fresh != '0) ? drive_len - CYC_W'(3) : '0;
    end else begin
      col_open <= col_left != '0;
      if (col_left != '0) col_left <= col_left - 1'b1;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      col_drive[r] = !close[r] || (active ? col_open : drive_len > CYC_W'(1));
    end
  end

  // Claims and holds
  assign active = state != ABO_IDLE;
  assign gate = active || alert_seen;
  // The claim starts with the alert, so that a drain of no cycles stops the
  // column picks at once
  assign close = active ? served : (alert_seen ? served_now : '0);
  assign col_allow = (state == ABO_IDLE && !(alert_seen && drain_len == '0)) || state == ABO_DRAIN;
  // No refresh between an alert and the rank's first RFM, except a critical one
  // taken first on a free rank, and that one only through the refresh owner
  // unless we request it. first_hold covers the cycles after the alert, and
  // alert_hold names the ranks that a low alert_n holds in this cycle, so
  // vt_refm can apply alert_n last.
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      first_hold[r]   = first_pending[r] && (!ref_first[r] || ref_own[r]);
      alert_hold[r]   = state == ABO_IDLE || (state == ABO_WAIT && high_since_rfm && !ref_first_free[r]);
      refresh_hold[r] = (state == ABO_IDLE && alert_seen) || (new_alert_wait && !ref_first_now[r]) ||
          first_hold[r];
    end
  end

  assign refresh_first = ref_first & first_pending;
  assign refresh_own   = ref_own;

endmodule
