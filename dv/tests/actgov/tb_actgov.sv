// Flat-port testbench wrapper around vt_actgov
module tb_actgov
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [            LONG_CYC_W-1:0] epoch_cyc,
    input  logic [             NUM_SUBCH-1:0] act_valid,
    input  logic [      NUM_SUBCH*PORT_W-1:0] act_port,
    input  logic [      NUM_SUBCH*RANK_W-1:0] act_rank,
    input  logic [        NUM_SUBCH*BG_W-1:0] act_bg,
    input  logic [        NUM_SUBCH*BA_W-1:0] act_bank,
    input  logic [             NUM_SUBCH-1:0] abo_event,
    input  logic [                       9:0] sel,
    output logic [                      31:0] count,
    output logic [          NUM_SUBCH*16-1:0] abo_count,
    output logic [NUM_SUBCH*NUM_PORTS*16-1:0] hot_max,
    output logic [NUM_SUBCH*NUM_PORTS*16-1:0] hot_max_prev
);

  vt_cfg_t cfg;
  vt_row_slot_t [NUM_SUBCH-1:0] row_issued;
  logic [31:0] abo_max_rank;
  logic [31:0] abo_max_bank;
  logic [NUM_PORTS-1:0][31:0] abo_cost;

  vt_act_if #(.NUM_PORTS(NUM_PORTS)) act[NUM_SUBCH] ();
  vt_safe_if #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS)
  ) safe[NUM_SUBCH] ();

  always_comb begin
    cfg           = '0;
    cfg.epoch_cyc = epoch_cyc;
  end
  assign row_issued = '0;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_act
    assign act[s].act_valid = act_valid[s];
    assign act[s].act_port  = act_port[s*PORT_W+:PORT_W];
    assign act[s].act_rank  = act_rank[s*RANK_W+:RANK_W];
    assign act[s].act_bg    = act_bg[s*BG_W+:BG_W];
    assign act[s].act_bank  = act_bank[s*BA_W+:BA_W];
    assign act[s].act_hold  = '0;
    assign safe[s].state = SAFE_OFF;
    assign safe[s].period_start = 1'b0;
    assign hot_max[s*NUM_PORTS*16+:NUM_PORTS*16] = u_actgov.g_subch[s].u_subch.hot_max;
    assign hot_max_prev[s*NUM_PORTS*16+:NUM_PORTS*16] = u_actgov.g_subch[s].u_subch.hot_max_prev;
  end

  vt_actgov #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_actgov (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .act          (act),
      .safe         (safe),
      .alert_n      ('1),
      .row_issued   (row_issued),
      .abo_max_clear(1'b0),
      .abo_event    (abo_event),
      .sel          (sel),
      .count        (count),
      .abo_max_rank (abo_max_rank),
      .abo_max_bank (abo_max_bank),
      .abo_cost     (abo_cost),
      .abo_count    (abo_count)
  );

endmodule
