// Refresh interval timer, debt, debt levels and REFsb bank index of one rank
module vt_refm_rank
  import vt_pkg::*;
#(
    parameter int unsigned DEBT_W = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic        [ CYC_W-1:0] interval,
    input  logic                     refsb_mode,
    input  logic                     mode_switch,
    input  logic                     self_refresh,
    input  logic                     refresh_issued,
    input  logic                     refab_issued,
    input  logic signed [DEBT_W-1:0] urgent_next,
    input  logic signed [DEBT_W-1:0] critical_next,
    input  logic signed [DEBT_W-1:0] floor_next,
    output logic signed [DEBT_W-1:0] debt,
    output logic                     due,
    output logic                     urgent,
    output logic                     critical,
    output logic                     above_floor,
    output logic                     srx_owed,
    output logic        [  BA_W-1:0] sb_bank
);

  localparam int unsigned SUM_W = DEBT_W + 3;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};
  localparam logic signed [DEBT_W-1:0] DEBT_ONE = DEBT_W'(1);
  // REFsb per REFab, the rounding term and one refresh, in the sum width
  localparam logic signed [SUM_W-1:0] SB_PER_AB = SUM_W'(4);
  localparam logic signed [SUM_W-1:0] SB_ROUND = SUM_W'(3);
  localparam logic signed [SUM_W-1:0] SUM_ONE = SUM_W'(1);

  logic        [ CYC_W-1:0] elapsed;
  logic                     tick;
  logic                     self_refresh_q;
  logic                     srx;
  logic signed [ SUM_W-1:0] payment;
  logic signed [ SUM_W-1:0] credit;
  logic signed [ SUM_W-1:0] debt_sum;
  logic signed [ SUM_W-1:0] scaled;
  logic signed [DEBT_W-1:0] debt_next;
  logic signed [DEBT_W-1:0] debt_d;

  // Interval timer
  assign tick = enable && !self_refresh && ({1'b0, elapsed} + 1'b1 >= {1'b0, interval});
  assign srx  = self_refresh_q && !self_refresh;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      elapsed <= '0;
    end else if (self_refresh || srx || tick) begin
      elapsed <= '0;
    end else begin
      elapsed <= elapsed + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      self_refresh_q <= 1'b0;
    end else begin
      self_refresh_q <= self_refresh;
    end
  end

  // Debt in refreshes of the current mode
  // A refresh of the other kind, picked before a mode change, pays what it
  // covers: four REFsb for a REFab, and nothing in REFab mode for a REFsb
  always_comb begin
    payment = '0;
    if (refresh_issued) begin
      if (refsb_mode && refab_issued) payment = SB_PER_AB;
      else if (refsb_mode || refab_issued) payment = SUM_ONE;
    end
  end

  assign credit   = tick ? SUM_ONE : '0;
  assign debt_sum = SUM_W'(debt) + credit - payment;

  // A mode switch restates the next debt in the new mode, so the debt and the
  // levels change units in the same cycle. Going to REFab we round up, so owed
  // REFsb are never dropped and only pulled-in credit is lost.
  always_comb begin
    scaled = debt_sum;
    if (mode_switch && !refsb_mode) begin
      scaled = debt_sum <<< 2;
    end else if (mode_switch) begin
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

  // The level flags are compared a cycle ahead, from the next debt and the
  // next levels, to keep the compares off the request paths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debt        <= '0;
      due         <= 1'b0;
      urgent      <= 1'b0;
      critical    <= 1'b0;
      above_floor <= 1'b0;
    end else begin
      debt        <= debt_d;
      due         <= debt_d >= DEBT_ONE;
      urgent      <= debt_d >= urgent_next;
      critical    <= debt_d >= critical_next;
      above_floor <= debt_d > floor_next;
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

  // REFsb walks bank indices 0 to 3, and a REFab restarts the walk
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      sb_bank <= '0;
    end else if (refresh_issued && refab_issued) begin
      sb_bank <= '0;
    end else if (refresh_issued) begin
      sb_bank <= sb_bank + 1'b1;
    end
  end

endmodule
