// Flat-port testbench top for vt_qos
module vt_qos_tb
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                       lat_en,
    input logic [   PORT_W-1:0]       lat_port,
    input logic [          3:0]       lat_reserve,
    input logic [NUM_PORTS-1:0][15:0] quantum,
    input logic [NUM_PORTS-1:0][15:0] byte_rate,
    input logic [NUM_PORTS-1:0][15:0] byte_burst,
    input logic [NUM_PORTS-1:0][15:0] act_rate,
    input logic [NUM_PORTS-1:0][ 7:0] act_burst,
    input logic [NUM_PORTS-1:0][ 6:0] rq_cap,
    input logic [NUM_PORTS-1:0][ 5:0] wq_cap,
    input logic [LONG_CYC_W-1:0]      scrub_interval,

    input  logic    [NUM_PORTS-1:0][NUM_SUBCH-1:0]                 rd_valid,
    input  vt_req_t [NUM_PORTS-1:0][NUM_SUBCH-1:0]                 rd_req,
    output logic    [NUM_PORTS-1:0][NUM_SUBCH-1:0]                 rd_ready,
    input  logic    [NUM_PORTS-1:0][NUM_SUBCH-1:0]                 wr_valid,
    input  vt_req_t [NUM_PORTS-1:0][NUM_SUBCH-1:0]                 wr_req,
    input  logic    [NUM_PORTS-1:0][NUM_SUBCH-1:0][    LINE_W-1:0] wr_data,
    input  logic    [NUM_PORTS-1:0][NUM_SUBCH-1:0][LINE_BYTES-1:0] wr_strb,
    output logic    [NUM_PORTS-1:0][NUM_SUBCH-1:0]                 wr_ready,

    output logic    [NUM_SUBCH-1:0]                 admit_valid,
    output vt_req_t [NUM_SUBCH-1:0]                 admit_req,
    output logic    [NUM_SUBCH-1:0][    LINE_W-1:0] admit_data,
    output logic    [NUM_SUBCH-1:0][LINE_BYTES-1:0] admit_strb,
    input  logic    [NUM_SUBCH-1:0][    RQ_IDX_W:0] rq_free,
    input  logic    [NUM_SUBCH-1:0][    WQ_IDX_W:0] wq_free,
    input  logic    [NUM_SUBCH-1:0]                 rq_release,
    input  logic    [NUM_SUBCH-1:0][    PORT_W-1:0] rq_release_port,
    input  logic    [NUM_SUBCH-1:0]                 wq_release,
    input  logic    [NUM_SUBCH-1:0][    PORT_W-1:0] wq_release_port,
    input  logic    [NUM_SUBCH-1:0]                 wq_release_scrub,

    input  logic [NUM_SUBCH-1:0]             act_valid,
    input  logic [NUM_SUBCH-1:0][PORT_W-1:0] act_port,
    input  logic [NUM_SUBCH-1:0]             pick_act,
    output logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] act_hold,
    output logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] act_token,

    input  logic    [NUM_SUBCH-1:0] scrub_valid,
    input  vt_req_t [NUM_SUBCH-1:0] scrub_req,
    output logic    [NUM_SUBCH-1:0] scrub_ready,

    output logic [NUM_PORTS-1:0][31:0] act_count
);

  vt_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.lat_en = lat_en;
    cfg.lat_port = lat_port;
    cfg.lat_reserve = lat_reserve;
    cfg.scrub_interval_cyc = scrub_interval;
    for (int n = 0; n < NUM_PORTS; n++) begin
      cfg.port[n].quantum = quantum[n];
      cfg.port[n].byte_rate = byte_rate[n];
      cfg.port[n].byte_burst = byte_burst[n];
      cfg.port[n].act_rate = act_rate[n];
      cfg.port[n].act_burst = act_burst[n];
      cfg.port[n].rq_cap = rq_cap[n];
      cfg.port[n].wq_cap = wq_cap[n];
    end
  end

  vt_linereq_if #(.NUM_SUBCH(NUM_SUBCH)) req[NUM_PORTS] ();
  vt_admit_if admit[NUM_SUBCH] ();
  vt_act_if #(.NUM_PORTS(NUM_PORTS)) act[NUM_SUBCH] ();

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_port
    assign req[n].rd_valid = rd_valid[n];
    assign req[n].rd_req = rd_req[n];
    assign rd_ready[n] = req[n].rd_ready;
    assign req[n].wr_valid = wr_valid[n];
    assign req[n].wr_req = wr_req[n];
    assign req[n].wr_data = wr_data[n];
    assign req[n].wr_strb = wr_strb[n];
    assign wr_ready[n] = req[n].wr_ready;
  end

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch
    assign admit_valid[k] = admit[k].valid;
    assign admit_req[k] = admit[k].req;
    assign admit_data[k] = admit[k].data;
    assign admit_strb[k] = admit[k].strb;
    assign admit[k].rq_free = rq_free[k];
    assign admit[k].wq_free = wq_free[k];
    assign admit[k].rq_release = rq_release[k];
    assign admit[k].rq_release_port = rq_release_port[k];
    assign admit[k].wq_release = wq_release[k];
    assign admit[k].wq_release_port = wq_release_port[k];
    assign admit[k].wq_release_scrub = wq_release_scrub[k];
    assign act[k].act_valid = act_valid[k];
    assign act[k].act_port = act_port[k];
    assign act[k].act_rank = '0;
    assign act[k].act_bg = '0;
    assign act[k].act_bank = '0;
    assign act[k].pick_act = pick_act[k];
    assign act_hold[k] = act[k].act_hold;
    assign act_token[k] = act[k].act_token;
  end

  vt_qos #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_qos (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .act_rate   (act_rate),
      .req        (req),
      .admit      (admit),
      .act        (act),
      .scrub_valid(scrub_valid),
      .scrub_req  (scrub_req),
      .scrub_ready(scrub_ready),
      .safe_state (SAFE_OFF),
      .safe_port  ('0),
      .act_count  (act_count)
  );

endmodule
