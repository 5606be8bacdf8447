// Refresh interval timer, debt and REFsb bank index of one rank
module vt_refm_rank
  import vt_pkg::*;
#(
    parameter int unsigned DEBT_W = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     enable,
    input  logic        [ CYC_W-1:0] interval,
    input  logic                     self_refresh,
    input  logic                     refresh_issued,
    output logic signed [DEBT_W-1:0] debt,
    output logic        [  BA_W-1:0] sb_bank
);

  localparam logic signed [DEBT_W-1:0] DEBT_MAX = {1'b0, {(DEBT_W - 1) {1'b1}}};
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = {1'b1, {(DEBT_W - 1) {1'b0}}};
  localparam logic signed [DEBT_W-1:0] DEBT_ONE = DEBT_W'(1);

  logic [CYC_W-1:0] elapsed;
  logic             tick;
  logic             self_refresh_q;
  logic             srx;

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

  // Debt: no refresh is owed in self-refresh, and one is owed at once after SRX
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      debt <= '0;
    end else if (srx) begin
      debt <= DEBT_ONE;
    end else if (tick && !refresh_issued) begin
      if (debt != DEBT_MAX) debt <= debt + DEBT_ONE;
    end else if (refresh_issued && !tick) begin
      if (debt != DEBT_MIN) debt <= debt - DEBT_ONE;
    end
  end

  // REFsb walks bank indices 0 to 3
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      sb_bank <= '0;
    end else if (refresh_issued) begin
      sb_bank <= sb_bank + 1'b1;
    end
  end

endmodule
