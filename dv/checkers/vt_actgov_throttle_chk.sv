// Throttled ACT rates stay between the floor and QOS_ACT_RATE
module vt_actgov_throttle_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned RATE_W    = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input vt_cfg_t                            cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic                               throttle_on,
    input logic [NUM_PORTS-1:0][RATE_W-1:0]   act_rate
);

  // A floor raised while throttling applies from the next step on, so the floor
  // check waits until the throttle has been off once
  logic [RATE_W-1:0] floor_q;
  logic              floor_moved;

  always_ff @(posedge clk) begin
    floor_q <= cfg.throttle_floor;
    if (!rst_n || !throttle_on) begin
      floor_moved <= 1'b0;
    end else if (cfg.throttle_floor > floor_q) begin
      floor_moved <= 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [RATE_W-1:0] lowest;
    logic [RATE_W-1:0] lowest_q;

    assign lowest = (cfg.throttle_floor < cfg.port[p].act_rate) ? cfg.throttle_floor : cfg.port[p].act_rate;

    // With Verilator 5.052, $past of a signal declared in a generate block reads
    // the first block's copy for every port, so we keep the previous value here.
    always_ff @(posedge clk) lowest_q <= lowest;

    a_rate_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> act_rate[p] <= $past(
        cfg.port[p].act_rate
    ))
    else $error("port %0d: throttled rate above QOS_ACT_RATE", p);

    a_rate_floor :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        throttle_on
    ) && !floor_moved && $stable(
        cfg
    ) |-> act_rate[p] >= lowest_q)
    else $error("port %0d: throttled rate below the floor", p);

    a_rate_off :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !$past(throttle_on) |->
        act_rate[p] == $past(cfg.port[p].act_rate))
    else $error("port %0d: throttle off but rate not QOS_ACT_RATE", p);
  end

endmodule

bind vt_actgov_throttle vt_actgov_throttle_chk #(
    .NUM_PORTS(NUM_PORTS),
    .RATE_W   (RATE_W)
) u_vt_actgov_throttle_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .throttle_on(throttle_on),
    .act_rate   (act_rate)
);
