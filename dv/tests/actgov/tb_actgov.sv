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
    input  logic [                       3:0] alert_lat,
    input  logic [                      15:0] throttle_floor,
    input  logic [                       3:0] throttle_step,
    input  logic                              throttle_en,
    input  logic                              timing_safe,
    input  logic [          NUM_PORTS*16-1:0] qos_act_rate,
    input  logic [             NUM_SUBCH-1:0] act_valid,
    input  logic [      NUM_SUBCH*PORT_W-1:0] act_port,
    input  logic [      NUM_SUBCH*RANK_W-1:0] act_rank,
    input  logic [        NUM_SUBCH*BG_W-1:0] act_bg,
    input  logic [        NUM_SUBCH*BA_W-1:0] act_bank,
    input  logic [             NUM_SUBCH-1:0] row_valid,
    input  logic [           NUM_SUBCH*4-1:0] row_cmd,
    input  logic [      NUM_SUBCH*RANK_W-1:0] row_rank,
    input  logic [        NUM_SUBCH*BG_W-1:0] row_bg,
    input  logic [        NUM_SUBCH*BA_W-1:0] row_bank,
    input  logic [             NUM_SUBCH-1:0] abo_event,
    input  logic [             NUM_SUBCH-1:0] abo_active,
    input  logic                              abo_max_clear,
    input  logic [                       9:0] sel,
    output logic [                      31:0] count,
    output logic [          NUM_SUBCH*16-1:0] abo_count,
    output logic [                      31:0] abo_max_rank,
    output logic [                      31:0] abo_max_bank,
    output logic [          NUM_PORTS*32-1:0] abo_cost,
    output logic [          NUM_PORTS*16-1:0] act_rate,
    output logic [NUM_SUBCH*NUM_PORTS*16-1:0] hot_max,
    output logic [NUM_SUBCH*NUM_PORTS*16-1:0] hot_max_prev
);

  vt_cfg_t cfg;
  vt_row_slot_t [NUM_SUBCH-1:0] row_issued;

  vt_act_if #(.NUM_PORTS(NUM_PORTS)) act[NUM_SUBCH] ();
  vt_safe_if #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS)
  ) safe[NUM_SUBCH] ();

  always_comb begin
    cfg                = '0;
    cfg.epoch_cyc      = epoch_cyc;
    cfg.alert_lat      = alert_lat;
    cfg.throttle_floor = throttle_floor;
    cfg.throttle_step  = throttle_step;
    cfg.throttle_en    = throttle_en;
    cfg.timing_safe    = timing_safe;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].act_rate = qos_act_rate[p*16+:16];
    end
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_act
    assign act[s].act_valid = act_valid[s];
    assign act[s].act_port  = act_port[s*PORT_W+:PORT_W];
    assign act[s].act_rank  = act_rank[s*RANK_W+:RANK_W];
    assign act[s].act_bg    = act_bg[s*BG_W+:BG_W];
    assign act[s].act_bank  = act_bank[s*BA_W+:BA_W];
    assign act[s].act_hold  = '0;
    assign act[s].pick_act  = 1'b0;
    always_comb begin
      row_issued[s]       = '0;
      row_issued[s].valid = row_valid[s];
      row_issued[s].cmd   = vt_row_cmd_e'(row_cmd[s*4+:4]);
      row_issued[s].rank  = row_rank[s*RANK_W+:RANK_W];
      row_issued[s].bg    = row_bg[s*BG_W+:BG_W];
      row_issued[s].bank  = row_bank[s*BA_W+:BA_W];
    end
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
      .row_issued   (row_issued),
      .abo_max_clear(abo_max_clear),
      .abo_event    (abo_event),
      .abo_active   (abo_active),
      .sel          (sel),
      .count        (count),
      .abo_max_rank (abo_max_rank),
      .abo_max_bank (abo_max_bank),
      .abo_cost     (abo_cost),
      .abo_count    (abo_count),
      .act_rate     (act_rate)
  );

endmodule
