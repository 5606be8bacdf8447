// Hot-bank maxima of one vt_actgov subchannel
module vt_actgov_chk #(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned COUNT_W   = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              epoch_end,
    input logic                              s3_valid,
    input logic [NUM_PORTS-1:0][COUNT_W-1:0] hot_max
);

  logic [NUM_PORTS-1:0][COUNT_W-1:0] hot_max_q;
  logic                              epoch_end_q;
  logic                              grew_ok;

  always_ff @(posedge clk) begin
    hot_max_q   <= hot_max;
    epoch_end_q <= epoch_end;
  end

  // Within an epoch a maximum never falls and rises by at most one per ACT
  always_comb begin
    grew_ok = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hot_max[p] < hot_max_q[p]) grew_ok = 1'b0;
      if ({1'b0, hot_max[p]} > {1'b0, hot_max_q[p]} + 1'b1) grew_ok = 1'b0;
    end
  end

  a_max_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !epoch_end_q |-> grew_ok)
  else $error("hot-bank maximum moved by more than one ACT");

  a_max_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && epoch_end_q |-> hot_max == '0)
  else $error("hot-bank maximum not cleared at the epoch boundary");

endmodule

bind vt_actgov_subch vt_actgov_chk #(
    .NUM_PORTS(NUM_PORTS),
    .COUNT_W  (COUNT_W)
) u_vt_actgov_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .epoch_end(epoch_end),
    .s3_valid (s3_valid),
    .hot_max  (hot_max)
);
