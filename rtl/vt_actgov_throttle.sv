// ACT rate throttle of every port.
// Each attributed ABO sets the port's throttled rate to the rate in force shifted right
// by STEP, not below FLOOR, and each epoch that ends with no ABO attributed to the port
// shifts it left by STEP, a rate of 0 shifting as 1. The rate in force is the smaller of the throttled rate and
// QOS_ACT_RATE, and with the throttle off (THROTTLE.EN clear or timing-safe mode) it is
// QOS_ACT_RATE.
module vt_actgov_throttle
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 8,
    parameter  int unsigned NUM_SUBCH = 2,
    localparam int unsigned RATE_W    = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input  vt_cfg_t                                cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   epoch_end,
    input  logic    [NUM_SUBCH-1:0]                attribute,
    input  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0] attributed,
    output logic    [NUM_PORTS-1:0][   RATE_W-1:0] act_rate
);

  localparam int unsigned STEP_W = $bits(cfg.throttle_step);
  localparam int unsigned DOWN_W = $clog2(NUM_SUBCH + 1);
  localparam int unsigned SHIFT_W = STEP_W + DOWN_W;
  localparam logic [RATE_W-1:0] FULL_RATE = '1;

  logic throttle_on;

  assign throttle_on = cfg.throttle_en && !cfg.timing_safe;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [  RATE_W-1:0] rate_q;
    logic [  RATE_W-1:0] limit;
    logic [  RATE_W-1:0] base;
    logic [  RATE_W-1:0] lowered;
    logic [  RATE_W-1:0] raised;
    logic [  RATE_W-1:0] climb;
    logic [2*RATE_W-1:0] raised_wide;
    logic [  DOWN_W-1:0] down;
    logic [ SHIFT_W-1:0] shift;
    logic                hit_q;

    assign limit = cfg.port[p].act_rate;
    assign base  = (rate_q < limit) ? rate_q : limit;

    always_comb begin
      down = '0;
      for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
        down += DOWN_W'(attribute[k] && attributed[k][p]);
      end
      shift       = SHIFT_W'(cfg.throttle_step) * SHIFT_W'(down);
      lowered     = (32'(shift) >= RATE_W) ? '0 : base >> shift;
      climb       = (rate_q == '0) ? RATE_W'(1) : rate_q;
      raised_wide = (2 * RATE_W)'(climb) << cfg.throttle_step;
      raised      = (raised_wide > (2 * RATE_W)'(FULL_RATE)) ? FULL_RATE : raised_wide[RATE_W-1:0];
    end

    // The throttled rate stays between FLOOR and 0xFFFF, and QOS_ACT_RATE limits only the
    // rate in force, so a rate that software raises again is never left under the floor.
    // The ABO flag of the epoch ending now includes an attribution of this cycle. A rate
    // at 0 (FLOOR 0) is raised from 1, because 0 shifted left would never climb back.
    always_ff @(posedge clk) begin
      if (!rst_n || !throttle_on) begin
        rate_q <= FULL_RATE;
        hit_q  <= 1'b0;
      end else if (down != '0) begin
        rate_q <= (lowered > cfg.throttle_floor) ? lowered : cfg.throttle_floor;
        hit_q  <= !epoch_end;
      end else if (epoch_end) begin
        rate_q <= hit_q ? rate_q : raised;
        hit_q  <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        act_rate[p] <= FULL_RATE;
      end else begin
        act_rate[p] <= throttle_on ? base : limit;
      end
    end
  end

endmodule
