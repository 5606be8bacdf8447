// Token bucket with a fixed-point fill rate and an integer burst, debited by whole units.
// Every candidate next level is computed in parallel so the late debit count only drives
// the final select. Debits may take the level below zero; it saturates at minus the largest
// burst so a requester that keeps being debited while held cannot wrap it.
module vt_qos_bucket #(
    parameter  int unsigned RATE_W     = 16,
    parameter  int unsigned FRAC_W     = 8,
    parameter  int unsigned BURST_W    = 16,
    parameter  int unsigned UNIT       = 64,
    parameter  int unsigned MAX_DEBITS = 2,
    localparam int unsigned DEBIT_W    = $clog2(MAX_DEBITS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ RATE_W-1:0] rate,
    input  logic [BURST_W-1:0] burst,
    input  logic [DEBIT_W-1:0] debits,
    output logic               ok
);

  localparam int unsigned LEVEL_W = BURST_W + FRAC_W + 2 + $clog2(MAX_DEBITS * UNIT + 1);
  localparam logic signed [LEVEL_W-1:0] UNIT_FP = LEVEL_W'(UNIT) <<< FRAC_W;
  localparam logic signed [LEVEL_W-1:0] FLOOR = -(LEVEL_W'(1) <<< (BURST_W + FRAC_W));

  logic signed [LEVEL_W-1:0] level;
  logic signed [LEVEL_W-1:0] filled;
  logic signed [LEVEL_W-1:0] cap;
  logic signed [LEVEL_W-1:0] candidate[MAX_DEBITS+1];
  logic candidate_ok[MAX_DEBITS+1];
  logic over;

  assign filled = level + LEVEL_W'(rate);
  assign cap = LEVEL_W'(burst) <<< FRAC_W;
  assign over = filled > cap;

  // One candidate per debit count
  always_comb begin
    for (int d = 0; d <= MAX_DEBITS; d++) begin
      candidate[d] = (over ? cap : filled) - LEVEL_W'(d) * UNIT_FP;
      if (candidate[d] < FLOOR) candidate[d] = FLOOR;
      candidate_ok[d] = candidate[d] >= UNIT_FP;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
      ok    <= 1'b0;
    end else begin
      level <= candidate[debits];
      ok    <= candidate_ok[debits];
    end
  end

endmodule
