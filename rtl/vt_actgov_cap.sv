// Timing-safe ACT cap of one subchannel: ACTs per port and bank in each cadence
// period, and the capped flag the slot engine reads
module vt_actgov_cap
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 8,
    parameter  int unsigned NUM_RANKS  = 2,
    localparam int unsigned BANKS      = NUM_RANKS * BANKS_PER_RANK,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned BANK_IDX_W = $clog2(BANKS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           7:0] cap,
    input logic                  period_start,
    input logic                  act_valid,
    input logic [PORT_IDX_W-1:0] act_port,
    input logic [BANK_IDX_W-1:0] act_bank,

    output logic [NUM_PORTS-1:0][BANKS-1:0] capped
);

  localparam int unsigned COUNT_W = 8;

  logic [NUM_PORTS-1:0][BANKS-1:0][COUNT_W-1:0] count;

  // A period start clears every count; an ACT in that cycle is the first of the new period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count  <= '0;
      capped <= '0;
    end else begin
      if (period_start) begin
        count  <= '0;
        capped <= (cap == '0) ? '1 : '0;
      end
      if (act_valid) begin
        automatic logic [COUNT_W-1:0] now = period_start ? '0 : count[act_port][act_bank];
        if (now != '1) count[act_port][act_bank] <= now + 1'b1;
        capped[act_port][act_bank] <= now + 1'b1 >= cap;
      end
    end
  end

endmodule
