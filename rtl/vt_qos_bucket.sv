// Token bucket with a fixed-point fill rate and an integer burst, debited by whole units.
// Every candidate next level is computed in parallel so the late debit count only drives
// the final select. Debits may take the level below zero; it saturates at minus the largest
// burst so a requester that keeps being debited while held cannot wrap it. UNIT must be a
// power of two. Besides ok, the whole units that the bucket will hold in the next cycle are
// given, clamped to 0 and to 2^UNITS_W - 1, for a requester that reserves units ahead of its
// debits, and due, which says that the bucket holds a unit or will hold one within LEAD
// cycles without debits.
module vt_qos_bucket #(
    parameter  int unsigned RATE_W     = 16,
    parameter  int unsigned FRAC_W     = 8,
    parameter  int unsigned BURST_W    = 16,
    parameter  int unsigned UNIT       = 64,
    parameter  int unsigned MAX_DEBITS = 2,
    parameter  int unsigned UNITS_W    = 4,
    parameter  int unsigned LEAD       = 0,
    localparam int unsigned DEBIT_W    = $clog2(MAX_DEBITS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ RATE_W-1:0] rate,
    input  logic [BURST_W-1:0] burst,
    input  logic [DEBIT_W-1:0] debits,
    output logic               ok,
    output logic [UNITS_W-1:0] units_d,
    output logic               due
);

  localparam int unsigned LEVEL_W = BURST_W + FRAC_W + 2 + $clog2(MAX_DEBITS * UNIT + 1);
  localparam logic signed [LEVEL_W-1:0] UNIT_FP = LEVEL_W'(UNIT) <<< FRAC_W;
  localparam logic signed [LEVEL_W-1:0] FLOOR = -(LEVEL_W'(1) <<< (BURST_W + FRAC_W));
  localparam int unsigned UNIT_SHIFT = FRAC_W + $clog2(UNIT);
  localparam logic signed [LEVEL_W-1:0] UNITS_TOP = LEVEL_W'((1 << UNITS_W) - 1);

  logic signed [LEVEL_W-1:0] level;
  logic signed [LEVEL_W-1:0] filled;
  logic signed [LEVEL_W-1:0] cap;
  logic signed [LEVEL_W-1:0] candidate[MAX_DEBITS+1];
  logic candidate_ok[MAX_DEBITS+1];
  logic [UNITS_W-1:0] candidate_units[MAX_DEBITS+1];
  logic candidate_due[MAX_DEBITS+1];
  logic over;
  logic signed [LEVEL_W-1:0] due_from;
  logic reachable;

  assign filled = level + LEVEL_W'(rate);
  assign cap = LEVEL_W'(burst) <<< FRAC_W;
  assign over = filled > cap;

  // A burst below one unit never lets the level reach one
  assign due_from = UNIT_FP - LEVEL_W'(LEAD) * LEVEL_W'(rate);
  assign reachable = cap >= UNIT_FP;

  // One candidate per debit count
  always_comb begin
    for (int d = 0; d <= MAX_DEBITS; d++) begin
      candidate[d] = (over ? cap : filled) - LEVEL_W'(d) * UNIT_FP;
      if (candidate[d] < FLOOR) candidate[d] = FLOOR;
      candidate_ok[d] = candidate[d] >= UNIT_FP;
      if (candidate[d] < UNIT_FP) candidate_units[d] = '0;
      else if ((candidate[d] >>> UNIT_SHIFT) > UNITS_TOP) candidate_units[d] = '1;
      else candidate_units[d] = UNITS_W'(candidate[d] >>> UNIT_SHIFT);
      candidate_due[d] = reachable && candidate[d] >= due_from;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
      ok    <= 1'b0;
      due   <= 1'b0;
    end else begin
      level <= candidate[debits];
      ok    <= candidate_ok[debits];
      due   <= candidate_due[debits];
    end
  end

  assign units_d = candidate_units[debits];

endmodule
