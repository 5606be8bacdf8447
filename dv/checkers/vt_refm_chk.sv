// Refresh debt bound, ABO ACT gate, first-RFM window and power-state copy of vt_refm
module vt_refm_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned DEBT_W    = 6,
    localparam int unsigned RUN_W    = TCK_W - PHASE_W + 1,
    localparam int unsigned LEFT_W   = 3
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input vt_cfg_t                                  cfg,
    input logic                                     enable,
    input logic                                     alert_n,
    input logic         [NUM_RANKS-1:0]             sr_state,
    input logic         [NUM_RANKS-1:0]             pd_state,
    input logic         [NUM_RANKS-1:0]             power_down,
    input logic         [NUM_RANKS-1:0]             self_refresh,
    input logic         [NUM_RANKS-1:0][DEBT_W-1:0] debt,
    input vt_row_slot_t                             row_issued,
    input logic         [NUM_RANKS-1:0]             abo_block_act,
    input logic                                     alert_stuck,

    // Sequencer state of vt_refm_abo, for the helper invariants
    input logic [          1:0]             abo_state,
    input logic [NUM_RANKS-1:0]             abo_served,
    input logic [NUM_RANKS-1:0][LEFT_W-1:0] abo_rfm_left,
    input logic                             abo_high_since,
    input logic [NUM_RANKS-1:0][ RUN_W-1:0] abo_busy_left,
    input logic [NUM_RANKS-1:0]             abo_busy_rfm,
    input logic [NUM_RANKS-1:0][       3:0] abo_credit_tail,
    input logic [NUM_RANKS-1:0][       3:0] abo_credit_prev,
    input logic [NUM_RANKS-1:0]             abo_first_pending,
    input logic                             window_active
);

  localparam int unsigned SINCE_W = 8;
  localparam int unsigned WINDOW_W = SINCE_W + PHASE_W + 1;
  // 180 ns at 2.5 ns per cycle
  localparam int unsigned ABO_WINDOW_CYC = 72;
  // Sequencer states of vt_refm_abo
  localparam logic [1:0] ABO_IDLE = 2'd0;
  localparam logic [1:0] ABO_DRAIN = 2'd1;
  localparam logic [1:0] ABO_RFM = 2'd2;
  localparam logic [1:0] ABO_WAIT = 2'd3;

  logic                                  debt_ok;
  logic                                  armed;
  logic                                  pending;
  logic                                  start;
  logic                                  rfm_issued;
  logic [ NUM_RANKS-1:0]                 rfm_rank;
  logic [ NUM_RANKS-1:0]                 served;
  logic [ NUM_RANKS-1:0][    LEFT_W-1:0] rfm_seen;
  logic [ NUM_RANKS-1:0][    LEFT_W-1:0] rfm_seen_next;
  logic [ NUM_RANKS-1:0]                 rank_done;
  logic [ NUM_RANKS-1:0][    LEFT_W-1:0] rfm_owed;
  logic [    LEFT_W-1:0]                 rfm_num;
  logic                                  gate_needed;
  logic                                  gate_ok;
  logic                                  low_ok;
  logic [ NUM_RANKS-1:0][     RUN_W-1:0] run_left;
  logic [ NUM_RANKS-1:0][           3:0] credit_tail;
  logic [ NUM_RANKS-1:0][           3:0] credit_prev;
  logic [ NUM_RANKS-1:0][    LEFT_W-1:0] credits;
  logic [     RUN_W-1:0]                 run_load;
  logic                                  credit_ok;
  logic                                  credit_two_ok;
  logic                                  power_ok;
  logic [ NUM_RANKS-1:0]                 first_left;
  logic [ NUM_RANKS-1:0]                 first_open;
  logic [ NUM_RANKS-1:0]                 rank_late;
  logic [   SINCE_W-1:0]                 since_q;
  logic [   SINCE_W-1:0]                 since;
  logic [  WINDOW_W-1:0]                 deadline;
  logic                                  window_ok;
  logic                                  pending_ok;
  logic                                  owed_ok;
  logic                                  running_ok;
  logic                                  wait_ok;
  logic                                  idle_ok;
  logic                                  state_ok;
  logic                                  run_ok;
  logic                                  first_ok;
  logic [     RUN_W-1:0]                 run_max;

  // Debt bound
  always_comb begin
    debt_ok = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if ($signed(debt[r]) > $signed(DEBT_W'(cfg.ref_postpone))) debt_ok = 1'b0;
    end
  end

  // Gate model: from an alert seen with alert_n high since the last RFM of the
  // last recovery, until every rank not in self-refresh has had its RFMs. An
  // RFMab whose tRFM had not ended when the device drove ALERT_n, ALERT_LAT
  // cycles before the alert is seen, is one of them, and so is every RFMab
  // issued since. With T_RFM at least 8 * ALERT_LAT tCK only a rank's last
  // two RFMabs can count, so the model times those two. While a stuck alert
  // repeats the RFMs (STATUS.ALERT_STUCK) no new recovery is modelled,
  // because a low between the repeated RFMs is no new alert.
  always_comb begin
    unique case (cfg.rfm_count)
      2'd0:    rfm_num = LEFT_W'(1);
      2'd1:    rfm_num = LEFT_W'(2);
      default: rfm_num = LEFT_W'(4);
    endcase
  end

  assign rfm_issued = row_issued.valid && row_issued.cmd == ROW_RFMAB;
  assign start      = enable && !alert_n && armed && !pending && !alert_stuck;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfm_rank[r]      = rfm_issued && row_issued.rank == RANK_W'(r);
      rfm_seen_next[r] = start ? credits[r] : rfm_seen[r];
      if (rfm_rank[r] && rfm_seen_next[r] != '1) rfm_seen_next[r] = rfm_seen_next[r] + 1'b1;
      rank_done[r] = rfm_seen_next[r] >= rfm_num || sr_state[r] || (start ? 1'b0 : !served[r]);
    end
  end

  // RFMabs that count for an alert seen now, less one issued in this cycle.
  // The last one counts while its tRFM runs and for credit_tail cycles after,
  // and the one before for credit_prev cycles. An RFMab may issue in the last
  // cycle of the tRFM before, which then counts ALERT_LAT cycles more.
  assign run_load = RUN_W'(({1'b0, cfg.timing.t_rfm} + TCK_W'(row_issued.phase) +
                            TCK_W'(PHASES - 1)) >> PHASE_W);

  always_comb begin
    credit_two_ok = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      credits[r] = LEFT_W'(run_left[r] != '0 || credit_tail[r] != '0) + LEFT_W'(credit_prev[r] != '0);
      if (rfm_rank[r] && (credit_prev[r] > 4'd1 || run_left[r] > RUN_W'(1))) credit_two_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      credit_tail <= '0;
      credit_prev <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rfm_rank[r]) begin
          credit_tail[r] <= (run_load <= RUN_W'(1)) ? cfg.alert_lat : '0;
          if (run_left[r] != '0) credit_prev[r] <= cfg.alert_lat;
          else credit_prev[r] <= (credit_tail[r] > 4'd1) ? credit_tail[r] - 1'b1 : '0;
        end else begin
          if (run_left[r] == RUN_W'(1)) credit_tail[r] <= cfg.alert_lat;
          else if (credit_tail[r] != '0) credit_tail[r] <= credit_tail[r] - 1'b1;
          if (credit_prev[r] != '0) credit_prev[r] <= credit_prev[r] - 1'b1;
        end
      end
    end
  end

  // Only the RFMs of a recovery clear armed. A cadence RFM of timing-safe mode
  // does not, just as it does not in the sequencer. The model starts afresh
  // while the unit is disabled, as the sequencer does.
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      armed    <= 1'b1;
      pending  <= 1'b0;
      served   <= '0;
      rfm_seen <= '0;
      run_left <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rfm_rank[r]) begin
          run_left[r] <= run_load - 1'b1;
        end else if (run_left[r] != '0) begin
          run_left[r] <= run_left[r] - 1'b1;
        end
      end
      if (start || (rfm_issued && pending)) armed <= 1'b0;
      else if (alert_n) armed <= 1'b1;
      if (start) served <= ~sr_state;
      rfm_seen <= rfm_seen_next;
      if (start || pending) pending <= !(&rank_done);
    end
  end

  // First-RFM window: every served rank's first RFM starts within 180 ns of
  // the alert at the device, which is ALERT_LAT cycles before our input. Times
  // are in tCK from the start of the device's alert cycle. A rank that can no
  // longer make it in the next cycle is late at once.
  assign since    = start ? '0 : since_q;
  assign deadline = WINDOW_W'(PHASES) * WINDOW_W'(ABO_WINDOW_CYC - 32'(cfg.alert_lat));

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      first_open[r] = (start ? credits[r] == '0 : first_left[r]) && !sr_state[r];
      if (rfm_rank[r]) begin
        rank_late[r] = first_open[r] &&
            WINDOW_W'(since) * WINDOW_W'(PHASES) + WINDOW_W'(row_issued.phase) > deadline;
      end else begin
        rank_late[r] = first_open[r] && (WINDOW_W'(since) + 1'b1) * WINDOW_W'(PHASES) > deadline;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      first_left <= '0;
      since_q    <= '0;
    end else begin
      first_left <= first_open & ~rfm_rank;
      if (since != '1) since_q <= since + 1'b1;
    end
  end

  assign window_ok = !enable || rank_late == '0;

  assign gate_needed = start || pending;
  assign gate_ok     = !gate_needed || &abo_block_act;
  assign low_ok      = !(enable && !alert_n) || &abo_block_act;
  assign power_ok    = power_down == pd_state && self_refresh == sr_state;

  // Helper invariants, which tie the gate model to the sequencer. A recovery
  // that the model waits for is draining or issuing RFMs, every served rank
  // has its RFMs either seen or still to go, and the sequencer drains or
  // issues RFMs only for such a recovery or a stuck repeat. A running RFMab
  // has the same time left in both, because no refresh or RFM starts on a
  // rank in its tRFM. The sequencer sees a new alert wherever the model does:
  // idle, or waiting with alert_n seen high since the last RFM (a rank that
  // entered self-refresh during the RFMs can end them without an RFM, and one
  // whose SRE was already picked leaves the model's count before the
  // sequencer's). The cadence RFMs of timing-safe mode fall outside the count.
  // An RFMab beyond the count, which only a window can issue, leaves nothing owed.
  // Both time the same RFMab credits.
  always_comb begin
    owed_ok    = 1'b1;
    running_ok = 1'b1;
    credit_ok  = credit_tail == abo_credit_tail && credit_prev == abo_credit_prev;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfm_owed[r] = (rfm_seen[r] >= rfm_num) ? '0 : rfm_num - rfm_seen[r];
      if (pending && served[r] && !sr_state[r] && !window_active &&
          !(abo_served[r] && abo_rfm_left[r] == rfm_owed[r])) begin
        owed_ok = 1'b0;
      end
      if (run_left[r] != (abo_busy_rfm[r] ? abo_busy_left[r] : '0)) running_ok = 1'b0;
    end
  end

  // Longest tRFM in cycles, at phase 7, less the issue cycle
  assign run_max = RUN_W'(({1'b0, cfg.timing.t_rfm} + TCK_W'(2 * PHASES - 2)) >> PHASE_W) - 1'b1;

  always_comb begin
    run_ok = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (run_left[r] > run_max) run_ok = 1'b0;
    end
  end

  // A rank waiting for its first RFM belongs to a recovery that the model
  // waits for, and the sequencer holds its refreshes until that RFM
  assign first_ok = (first_left & ~sr_state & ~abo_first_pending) == '0 &&
      (!(|(first_left & ~sr_state)) || pending);

  assign pending_ok = !pending || abo_state == ABO_DRAIN || abo_state == ABO_RFM;
  assign state_ok   = window_active || sr_state != '0 || (abo_state == ABO_DRAIN ? pending :
      abo_state != ABO_RFM || pending || alert_stuck);
  assign wait_ok    = !(abo_state == ABO_WAIT && armed && !alert_stuck && sr_state == '0) ||
      abo_high_since;
  assign idle_ok    = abo_state != ABO_IDLE || (!alert_stuck && armed);

`ifdef FORMAL
  // One-expression forms for Yosys, which reads no implication
  f_debt_bound :
  assert property (@(posedge clk) !rst_n || !enable || debt_ok);
  f_abo_gate :
  assert property (@(posedge clk) !rst_n || gate_ok);
  f_alert_low_gate :
  assert property (@(posedge clk) !rst_n || low_ok);
  f_power_copy :
  assert property (@(posedge clk) !rst_n || power_ok);
  f_rfm_window :
  assert property (@(posedge clk) !rst_n || window_ok);
  f_pending_active :
  assert property (@(posedge clk) !rst_n || pending_ok);
  f_rfm_owed :
  assert property (@(posedge clk) !rst_n || owed_ok);
  f_rfm_running :
  assert property (@(posedge clk) !rst_n || running_ok);
  f_rfm_credit :
  assert property (@(posedge clk) !rst_n || credit_ok);
  f_wait_armed :
  assert property (@(posedge clk) !rst_n || wait_ok);
  f_idle_armed :
  assert property (@(posedge clk) !rst_n || idle_ok);
  f_sequencer_pending :
  assert property (@(posedge clk) !rst_n || state_ok);
  f_rfm_time :
  assert property (@(posedge clk) !rst_n || run_ok);
  f_first_pending :
  assert property (@(posedge clk) !rst_n || first_ok);
`else
  a_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> debt_ok)
  else $error("refresh debt above REF_CFG.POSTPONE");

  a_abo_gate :
  assert property (@(posedge clk) disable iff (!rst_n) gate_needed |-> &abo_block_act)
  else $error("ACT allowed between an alert and the end of its RFMs");

  a_alert_low_gate :
  assert property (@(posedge clk) disable iff (!rst_n) (enable && !alert_n) |-> &abo_block_act)
  else $error("ACT allowed while alert_n is low");

  a_power_copy :
  assert property (@(posedge clk) disable iff (!rst_n) power_ok)
  else $error("power-state copy differs from pd_state or sr_state");

  a_rfm_window :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> rank_late == '0)
  else $error("first RFM after an alert outside the 180 ns window");

  a_pending_active :
  assert property (@(posedge clk) disable iff (!rst_n) pending |->
      abo_state == ABO_DRAIN || abo_state == ABO_RFM)
  else $error("gate model waits for RFMs that the sequencer no longer issues");

  a_rfm_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owed_ok)
  else $error("sequencer owes fewer RFMs than the gate model");

  a_rfm_running :
  assert property (@(posedge clk) disable iff (!rst_n) running_ok)
  else $error("running RFMab time differs from the gate model");

  a_rfm_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok)
  else $error("RFMab credits differ from the gate model");

  // An RFMab that still counts is dropped only with T_RFM below 8 * ALERT_LAT
  // tCK, or with an RFMab issued before the last cycle of another's tRFM
  a_rfm_credit_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable |-> credit_two_ok)
  else $error("an RFMab that still counts leaves the gate model's two credits");

  a_wait_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      abo_state == ABO_WAIT && armed && !alert_stuck && sr_state == '0 |-> abo_high_since)
  else $error("gate model would see a new alert that the sequencer does not");

  a_idle_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      abo_state == ABO_IDLE |-> !alert_stuck && armed)
  else $error("gate model would miss a new alert");

  a_sequencer_pending :
  assert property (@(posedge clk) disable iff (!rst_n) state_ok)
  else $error("sequencer drains or issues RFMs for no recovery of the gate model");

  a_rfm_time :
  assert property (@(posedge clk) disable iff (!rst_n) run_ok)
  else $error("running RFMab time above T_RFM");

  a_first_pending :
  assert property (@(posedge clk) disable iff (!rst_n) first_ok)
  else $error("first RFM awaited outside a recovery, or refreshes not held for it");
`endif

endmodule

bind vt_refm vt_refm_chk #(
    .NUM_RANKS(NUM_RANKS),
    .DEBT_W   (DEBT_W)
) u_vt_refm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .enable        (enable),
    .alert_n       (alert_n),
    .sr_state      (sr_state),
    .pd_state      (pd_state),
    .power_down    (power_down),
    .self_refresh  (self_refresh),
    .debt          (debt),
    .row_issued    (maint.row_issued),
    .abo_block_act (maint.abo_block_act),
    .alert_stuck   (alert_stuck),
    .abo_state     (u_abo.state),
    .abo_served    (u_abo.served),
    .abo_rfm_left  (u_abo.rfm_left),
    .abo_high_since(u_abo.high_since_rfm),
    .abo_busy_left (u_abo.busy_left),
    .abo_busy_rfm  (u_abo.busy_rfm),
    .abo_credit_tail(u_abo.credit_tail),
    .abo_credit_prev(u_abo.credit_prev),
    .abo_first_pending(u_abo.first_pending),
    .window_active (window_active)
);
