// Power-down and self-refresh control of one subchannel.
// Each rank counts the cycles it has had no queued entry. Past PD_IDLE it enters
// power-down, which it leaves for traffic or for any refresh the rank wants.
// Past SR_IDLE it is closed and put in self-refresh once it owes no refresh and
// alert_n has been high long enough since its last precharge. A table claim wakes
// the rank from either state and keeps it awake until the claim ends. States
// follow the commands seen on the row slot, never the requests.
module vt_pwr
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input  vt_cfg_t                        cfg,
    // verilator lint_on UNUSEDSIGNAL
           vt_maint_if.pwr                 maint,
    input  logic                           enable,
    input  logic                           alert_n,
    input  logic                           abo_active,
    // Timing-safe mode: power-down and self-refresh off
    input  logic                           power_hold,
    input  logic           [NUM_RANKS-1:0] ref_due,
    input  logic           [NUM_RANKS-1:0] ref_pending,
    output logic           [NUM_RANKS-1:0] pd_state,
    output logic           [NUM_RANKS-1:0] sr_state
);

  localparam int unsigned ALERT_COUNT_W = 5;

  typedef enum logic [1:0] {
    PWR_ON       = 2'd0,
    PWR_PD       = 2'd1,
    PWR_SR_ENTRY = 2'd2,
    PWR_SR       = 2'd3
  } vt_pwr_state_e;

  vt_pwr_state_e [NUM_RANKS-1:0]                    state;
  logic          [NUM_RANKS-1:0][        CYC_W-1:0] idle_count;
  logic          [NUM_RANKS-1:0][ALERT_COUNT_W-1:0] alert_high_count;
  logic          [NUM_RANKS-1:0]                    issued;
  logic          [NUM_RANKS-1:0]                    precharged;
  logic          [NUM_RANKS-1:0]                    pd_idle;
  logic          [NUM_RANKS-1:0]                    sr_idle;
  logic          [NUM_RANKS-1:0]                    alert_quiet;
  logic          [NUM_RANKS-1:0]                    sr_abort;
  logic          [NUM_RANKS-1:0]                    want_exit;
  logic          [NUM_RANKS-1:0]                    want_entry;
  vt_row_cmd_e   [NUM_RANKS-1:0]                    exit_cmd;
  vt_row_cmd_e   [NUM_RANKS-1:0]                    entry_cmd;
  logic                                             alert_seen;
  logic                                             pd_on;
  logic                                             sr_on;

  assign pd_on = cfg.pd_en && !power_hold;
  assign sr_on = cfg.sr_en && !power_hold;

  assign alert_seen = !alert_n || abo_active;

  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    assign issued[r] = maint.row_issued.valid && maint.row_issued.rank == RANK_W'(r);
    assign precharged[r] = issued[r] &&
        (maint.row_issued.cmd == ROW_PRE || maint.row_issued.cmd == ROW_PREAB);

    // Idle time: cycles without a queued entry for the rank
    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        idle_count[r] <= '0;
      end else if (maint.rank_demand[r] || sr_abort[r]) begin
        idle_count[r] <= '0;
      end else if (idle_count[r] != '1) begin
        idle_count[r] <= idle_count[r] + 1'b1;
      end
    end

    // alert_n high since the last precharge of the rank
    always_ff @(posedge clk) begin
      if (!rst_n || !enable) begin
        alert_high_count[r] <= '0;
      end else if (precharged[r] || !alert_n) begin
        alert_high_count[r] <= '0;
      end else if (alert_high_count[r] != '1) begin
        alert_high_count[r] <= alert_high_count[r] + 1'b1;
      end
    end

    assign pd_idle[r] = pd_on && idle_count[r] >= cfg.pd_idle_cyc;
    assign sr_idle[r] = sr_on && idle_count[r] >= cfg.sr_idle_cyc;
    assign alert_quiet[r] = alert_high_count[r] > ALERT_COUNT_W'(cfg.alert_lat);

    // An alert, new traffic, a table claim or a disabled mode abandons a self-refresh entry
    assign sr_abort[r] = state[r] == PWR_SR_ENTRY &&
        (alert_seen || maint.rank_demand[r] || maint.tbl_close[r] || !sr_on || !enable);

    // State follows the issued commands. An entry picked before its request was
    // withdrawn (by an alert, traffic or a move to SR_ENTRY) still issues up to two
    // cycles later, so a PDE or SRE takes effect in every state.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[r] <= PWR_ON;
      end else if (issued[r] && maint.row_issued.cmd == ROW_PDE) begin
        state[r] <= PWR_PD;
      end else if (issued[r] && maint.row_issued.cmd == ROW_SRE) begin
        state[r] <= PWR_SR;
      end else begin
        unique case (state[r])
          PWR_ON: begin
            if (enable && sr_idle[r] && !alert_seen && !ref_due[r] && !maint.tbl_close[r]) begin
              state[r] <= PWR_SR_ENTRY;
            end
          end
          PWR_PD: begin
            if (issued[r] && maint.row_issued.cmd == ROW_PDX) state[r] <= PWR_ON;
          end
          PWR_SR_ENTRY: begin
            if (sr_abort[r]) state[r] <= PWR_ON;
          end
          PWR_SR: begin
            if (issued[r] && maint.row_issued.cmd == ROW_SRX) state[r] <= PWR_ON;
          end
          default: state[r] <= PWR_ON;
        endcase
      end
    end

    // Exits: new traffic, a refresh wanted, an alert, a table claim, or the mode
    // turned off. A pulled-in refresh wakes the rank as well. Otherwise
    // a sleeping rank would drift from -PULLIN up to one owed and then take the
    // whole pull-in as a burst, so refreshes would stop for PULLIN intervals at
    // a time. During a timing commit a rank leaves power-down only to close its
    // banks or for an alert's RFMs, and none leaves self-refresh, so exit times
    // do not stretch the commit.
    always_comb begin
      want_exit[r] = 1'b0;
      exit_cmd[r]  = ROW_PDX;
      if (state[r] == PWR_PD && maint.commit_hold) begin
        want_exit[r] = !maint.rank_closed[r] || alert_seen;
      end else if (state[r] == PWR_PD) begin
        want_exit[r] = maint.rank_demand[r] || ref_pending[r] || alert_seen || sr_idle[r] ||
            maint.tbl_close[r] || !pd_on || !enable;
      end else if (state[r] == PWR_SR) begin
        exit_cmd[r] = ROW_SRX;
        want_exit[r] = !abo_active && !maint.commit_hold &&
            (maint.rank_demand[r] || maint.tbl_close[r] || !sr_on || !enable);
      end
      if (issued[r] && maint.row_issued.cmd == exit_cmd[r]) want_exit[r] = 1'b0;
    end

    // Entries: power-down from idle, self-refresh once closed and paid up
    always_comb begin
      want_entry[r] = 1'b0;
      entry_cmd[r]  = ROW_PDE;
      if (maint.commit_hold) begin
        want_entry[r] = 1'b0;
      end else if (state[r] == PWR_ON) begin
        want_entry[r] = enable && pd_idle[r] && !sr_idle[r] && !alert_seen && !ref_pending[r] &&
            !maint.rank_busy[r] && !maint.tbl_close[r];
      end else if (state[r] == PWR_SR_ENTRY) begin
        entry_cmd[r] = ROW_SRE;
        want_entry[r] = !sr_abort[r] && maint.rank_closed[r] && !ref_pending[r] && alert_quiet[r] &&
            !maint.rank_busy[r];
      end
      if (issued[r] && maint.row_issued.cmd == entry_cmd[r]) want_entry[r] = 1'b0;
    end

    assign pd_state[r]            = state[r] == PWR_PD;
    assign sr_state[r]            = state[r] == PWR_SR;
    assign maint.pwr_block_act[r] = state[r] != PWR_ON;
    assign maint.pwr_close[r]     = state[r] == PWR_SR_ENTRY;
  end

  // One request: exits before entries, lower rank first
  always_comb begin
    maint.pwr_req      = '0;
    maint.pwr_req.slot = MAINT_ROW;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (want_entry[r]) begin
        maint.pwr_req.valid   = 1'b1;
        maint.pwr_req.row_cmd = entry_cmd[r];
        maint.pwr_req.rank    = RANK_W'(r);
      end
    end
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (want_exit[r]) begin
        maint.pwr_req.valid   = 1'b1;
        maint.pwr_req.row_cmd = exit_cmd[r];
        maint.pwr_req.rank    = RANK_W'(r);
      end
    end
  end

endmodule
