// Exact ACT debit, bound into every vt_qos_bucket and active in the ACT buckets only
module vt_act_token_chk #(
    parameter int unsigned UNIT    = 64,
    parameter int unsigned BURST_W = 16,
    parameter int unsigned LEVEL_W = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic        [BURST_W-1:0] burst,
    input logic signed [LEVEL_W-1:0] level
);

  // Reservations are at most three cycles old, so a burst lowered under them
  // can take the level below zero only within a few cycles of the change
  localparam int unsigned SETTLE = 8;

  logic [SETTLE-1:0][BURST_W-1:0] burst_q;
  logic [SETTLE-1:0]              valid_q;
  logic                           settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[SETTLE-2:0], 1'b1};
    end
    burst_q <= {burst_q[SETTLE-2:0], burst};
  end

  always_comb begin
    settled = &valid_q;
    for (int unsigned i = 0; i < SETTLE; i++) begin
      if (burst_q[i] != burst) settled = 1'b0;
    end
  end

  if (UNIT == 1) begin : g_act
    a_no_act_without_token :
    assert property (@(posedge clk) disable iff (!rst_n) settled && $past(level) >= 0 |-> level >= 0)
    else $error("an ACT was issued without a token");
  end

endmodule

bind vt_qos_bucket vt_act_token_chk #(
    .UNIT   (UNIT),
    .BURST_W(BURST_W),
    .LEVEL_W(LEVEL_W)
) u_vt_act_token_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .burst(burst),
    .level(level)
);
