// Refresh interval timer, debt, debt levels, refresh mode, REFsb bank index and
// latency-class hold of one rank.
// The rank keeps its own refresh mode. When REFSB_MODE changes, the rank pays what
// it owes in its old mode first, every owed refresh as a soft one, and switches in
// the first cycle its debt is at or below zero. The switch restarts the timer with
// the new interval and restates the credit in refreshes of the new mode.
// A refresh below the urgent level notes the reserved banks in the cycle it is
// first wanted and waits until each noted holder has left. REFsb takes the
// indices of a set in any order, so an index without a noted holder goes first.
module vt_refm_rank
  import vt_pkg::*;
#(
    parameter  int unsigned DEBT_W = 8,
    localparam int unsigned SB_IDX = 1 << BA_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             enable,
    input  logic        [         CYC_W-1:0] t_refi,
    input  logic        [         CYC_W-1:0] t_refisb,
    input  logic                             target_mode,
    input  logic                             target_next,
    input  logic                             self_refresh,
    input  logic                             refresh_issued,
    input  logic                             refab_issued,
    input  logic        [          BA_W-1:0] issued_bank,
    input  logic        [BANKS_PER_RANK-1:0] lat_bank,
    input  logic        [BANKS_PER_RANK-1:0] lat_left,
    input  logic                             hold_wanted,
    input  logic                             requested,
    input  logic signed [        DEBT_W-1:0] soft_sb,
    input  logic signed [        DEBT_W-1:0] urgent_ab,
    input  logic signed [        DEBT_W-1:0] urgent_sb,
    input  logic signed [        DEBT_W-1:0] critical_ab,
    input  logic signed [        DEBT_W-1:0] critical_sb,
    input  logic signed [        DEBT_W-1:0] floor_level,
    output logic                             refsb_mode,
    output logic signed [        DEBT_W-1:0] debt,
    output logic                             due,
    output logic                             soft_due,
    output logic                             urgent,
    output logic                             critical,
    output logic                             above_floor,
    output logic                             srx_owed,
    output logic        [          BA_W-1:0] sb_bank,
    output logic                             lat_held
);

  localparam int unsigned SUM_W = DEBT_W + 3;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};
  localparam logic signed [DEBT_W-1:0] DEBT_ONE = DEBT_W'(1);
  // REFsb per REFab, the rounding term and one refresh, in the sum width
  localparam logic signed [SUM_W-1:0] SB_PER_AB = SUM_W'(4);
  localparam logic signed [SUM_W-1:0] SB_ROUND = SUM_W'(3);
  localparam logic signed [SUM_W-1:0] SUM_ONE = SUM_W'(1);

  logic        [         CYC_W-1:0] interval;
  logic        [         CYC_W-1:0] elapsed;
  logic                             tick;
  logic                             changing;
  logic                             self_refresh_q;
  logic                             srx;
  logic                             switch_now;
  logic                             mode_d;
  logic                             changing_d;
  logic signed [         SUM_W-1:0] payment;
  logic signed [         SUM_W-1:0] credit;
  logic signed [         SUM_W-1:0] debt_sum;
  logic signed [         SUM_W-1:0] scaled;
  logic signed [        DEBT_W-1:0] debt_next;
  logic signed [        DEBT_W-1:0] debt_d;
  logic signed [        DEBT_W-1:0] soft_level;
  logic signed [        DEBT_W-1:0] urgent_level;
  logic signed [        DEBT_W-1:0] critical_level;
  logic                             armed;
  logic        [BANKS_PER_RANK-1:0] noted;
  logic        [BANKS_PER_RANK-1:0] noted_d;
  logic        [        SB_IDX-1:0] hold;
  logic        [        SB_IDX-1:0] hold_d;
  logic        [        SB_IDX-1:0] done;
  logic        [        SB_IDX-1:0] done_d;
  logic        [          BA_W-1:0] next_bank;

  // Mode switch
  // Every term is a register, so the switch stays off the debt's long path. A
  // rank in self-refresh, or in its SRX cycle, keeps its mode until the refresh
  // owed at SRX is paid.
  assign changing   = refsb_mode != target_mode;
  assign srx        = self_refresh_q && !self_refresh;
  assign switch_now = changing && !due && !self_refresh && !self_refresh_q;
  assign mode_d     = switch_now ? target_mode : refsb_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refsb_mode     <= 1'b0;
      interval       <= '0;
      self_refresh_q <= 1'b0;
    end else begin
      refsb_mode     <= mode_d;
      interval       <= mode_d ? t_refisb : t_refi;
      self_refresh_q <= self_refresh;
    end
  end

  // Interval timer, restarted by the switch
  assign tick = enable && !self_refresh && !switch_now &&
      ({1'b0, elapsed} + 1'b1 >= {1'b0, interval});

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      elapsed <= '0;
    end else if (self_refresh || srx || tick || switch_now) begin
      elapsed <= '0;
    end else begin
      elapsed <= elapsed + 1'b1;
    end
  end

  // Debt in refreshes of the rank's mode
  // A refresh of the other kind, picked before a switch, pays what it covers:
  // four REFsb for a REFab, and nothing in REFab mode for a REFsb
  always_comb begin
    payment = '0;
    if (refresh_issued) begin
      if (refsb_mode && refab_issued) payment = SB_PER_AB;
      else if (refsb_mode || refab_issued) payment = SUM_ONE;
    end
  end

  assign credit   = tick ? SUM_ONE : '0;
  assign debt_sum = SUM_W'(debt) + credit - payment;

  // The switch comes with the debt at or below zero, so it restates credit only.
  // n REFab become 4n REFsb, and m REFsb become floor(m / 4) REFab, which is
  // the negative sum rounded up.
  always_comb begin
    scaled = debt_sum;
    if (switch_now && !refsb_mode) begin
      scaled = debt_sum <<< 2;
    end else if (switch_now) begin
      scaled = (debt_sum + SB_ROUND) >>> 2;
    end
  end

  always_comb begin
    if (scaled > SUM_W'(DEBT_MAX)) debt_next = DEBT_MAX;
    else if (scaled < SUM_W'(DEBT_MIN)) debt_next = DEBT_MIN;
    else debt_next = DEBT_W'(scaled);
  end

  // No refresh is owed in self-refresh, and one is owed at once after SRX
  always_comb begin
    if (!enable) debt_d = '0;
    else if (srx) debt_d = DEBT_ONE;
    else debt_d = debt_next;
  end

  // Levels of the next cycle's mode. While a change waits for the debt, the soft
  // level is one owed refresh, so the debt goes whatever waits but still takes the
  // latency-class hold. The urgent level stays that of the old mode, because an
  // urgent refresh of a whole debt would go back to back past the latency-class
  // target. REFab mode has no soft level of its own.
  assign changing_d     = mode_d != target_next;
  assign soft_level     = changing_d ? DEBT_ONE : (mode_d ? soft_sb : urgent_ab);
  assign urgent_level   = mode_d ? urgent_sb : urgent_ab;
  assign critical_level = mode_d ? critical_sb : critical_ab;

  // The level flags are compared a cycle ahead, from the next debt and the
  // next levels, to keep the compares off the request paths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debt        <= '0;
      due         <= 1'b0;
      soft_due    <= 1'b0;
      urgent      <= 1'b0;
      critical    <= 1'b0;
      above_floor <= 1'b0;
    end else begin
      debt        <= debt_d;
      due         <= debt_d >= DEBT_ONE;
      soft_due    <= debt_d >= soft_level;
      urgent      <= debt_d >= urgent_level;
      critical    <= debt_d >= critical_level;
      above_floor <= debt_d > floor_level;
    end
  end

  // Refresh owed at SRX
  // Set with the debt of one at SRX, so the two are seen in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !enable || refresh_issued) begin
      srx_owed <= 1'b0;
    end else if (srx) begin
      srx_owed <= 1'b1;
    end
  end

  // Latency-class hold
  // The holders are noted in the first cycle the refresh is wanted, so holders
  // that come later, the next holder of a noted bank included, never hold it
  always_comb begin
    noted_d = armed ? noted & lat_bank & ~lat_left : lat_bank;
    hold_d  = '0;
    for (int b = 0; b < BANKS_PER_RANK; b++) begin
      if (noted_d[b]) hold_d[b%SB_IDX] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      noted <= '0;
      hold  <= '0;
    end else begin
      armed <= enable && hold_wanted && !refresh_issued;
      noted <= noted_d;
      hold  <= hold_d;
    end
  end

  assign lat_held = !armed || (refsb_mode ? hold[sb_bank] : |hold);

  // REFsb order
  // Each index goes once per set of four, in any order, and a REFab starts a new
  // set. The next index is the lowest one left in the set that no holder needs,
  // or the lowest one left. It stays put while the rank requests its refresh.
  always_comb begin
    done_d = done;
    if (refresh_issued && refab_issued) begin
      done_d = '0;
    end else if (refresh_issued) begin
      done_d[issued_bank] = 1'b1;
      if (&done_d) done_d = '0;
    end
  end

  always_comb begin
    next_bank = sb_bank;
    if (!requested || refresh_issued) begin
      next_bank = '0;
      for (int i = SB_IDX - 1; i >= 0; i--) begin
        if (!done_d[i]) next_bank = BA_W'(i);
      end
      for (int i = SB_IDX - 1; i >= 0; i--) begin
        if (!done_d[i] && !hold_d[i]) next_bank = BA_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      done    <= '0;
      sb_bank <= '0;
    end else begin
      done    <= done_d;
      sb_bank <= next_bank;
    end
  end

endmodule
