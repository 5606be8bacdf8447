// Formal harness for vt_qos at the small build's size, vt_qos_chk bound in its arbiter
module vt_qos_formal
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 2,
    parameter  int unsigned RQ_DEPTH   = 32,
    parameter  int unsigned WQ_DEPTH   = 16,
    // Latency-class port, or -1 with the latency class off
    parameter  int          LAT_PORT   = -1,
    localparam int unsigned NUM_SUBCH  = 1,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input vt_cfg_t              cfg_in,
    input logic [NUM_PORTS-1:0] short_quantum,
    input logic    [NUM_PORTS-1:0][15:0] act_rate,

    input logic    [NUM_PORTS-1:0]                 rd_valid,
    input vt_req_t [NUM_PORTS-1:0]                 rd_req,
    input logic    [NUM_PORTS-1:0]                 wr_valid,
    input vt_req_t [NUM_PORTS-1:0]                 wr_req,
    input logic    [NUM_PORTS-1:0][    LINE_W-1:0] wr_data,
    input logic    [NUM_PORTS-1:0][LINE_BYTES-1:0] wr_strb,
    input logic                                    scrub_valid,
    input vt_req_t                                 scrub_req,
    input vt_safe_state_e                          safe_state,
    input logic    [PORT_IDX_W-1:0]                safe_port,

    input logic              rq_release,
    input logic [PORT_W-1:0] rq_release_port,
    input logic              wq_release,
    input logic [PORT_W-1:0] wq_release_port,
    input logic              wq_release_scrub,

    input logic              act_valid,
    input logic [PORT_W-1:0] act_port,
    input logic [RANK_W-1:0] act_rank,
    input logic [  BG_W-1:0] act_bg,
    input logic [  BA_W-1:0] act_bank,
    input logic              pick_act
);

  vt_linereq_if #(.NUM_SUBCH(NUM_SUBCH)) linereq[NUM_PORTS] ();
  vt_admit_if admit[NUM_SUBCH] ();
  vt_act_if #(.NUM_PORTS(NUM_PORTS)) act[NUM_SUBCH] ();

  vt_cfg_t cfg;
  logic [NUM_SUBCH-1:0] scrub_ready;
  logic [NUM_PORTS-1:0][31:0] act_count;

  logic [RQ_IDX_W:0] rq_used;
  logic [WQ_IDX_W:0] wq_used;
  logic [NUM_PORTS-1:0][RQ_IDX_W:0] rq_count;
  logic [NUM_PORTS-1:0][WQ_IDX_W:0] wq_count;
  logic [WQ_IDX_W:0] scrub_count;
  logic rq_insert;
  logic wq_insert;

  // Ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign linereq[p].rd_valid = rd_valid[p];
    assign linereq[p].rd_req   = rd_req[p];
    assign linereq[p].wr_valid = wr_valid[p];
    assign linereq[p].wr_req   = wr_req[p];
    assign linereq[p].wr_data  = wr_data[p];
    assign linereq[p].wr_strb  = wr_strb[p];
  end

  // Queue and scheduler side
  assign admit[0].rq_free          = (RQ_IDX_W + 1)'(RQ_DEPTH) - rq_used;
  assign admit[0].wq_free          = (WQ_IDX_W + 1)'(WQ_DEPTH) - wq_used;
  assign admit[0].rq_release       = rq_release;
  assign admit[0].rq_release_port  = rq_release_port;
  assign admit[0].wq_release       = wq_release;
  assign admit[0].wq_release_port  = wq_release_port;
  assign admit[0].wq_release_scrub = wq_release_scrub;
  assign act[0].act_valid          = act_valid;
  assign act[0].act_port           = act_port;
  assign act[0].act_rank           = act_rank;
  assign act[0].act_bg             = act_bg;
  assign act[0].act_bank           = act_bank;
  assign act[0].pick_act           = pick_act;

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
      .req        (linereq),
      .admit      (admit),
      .act        (act),
      .scrub_valid(scrub_valid),
      .scrub_req  (scrub_req),
      .scrub_ready(scrub_ready),
      .safe_state (safe_state),
      .safe_port  (safe_port),
      .act_count  (act_count)
  );

  // Reset in the first cycle, then configuration held
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    if (started) assume (cfg_in == $past(cfg_in) && short_quantum == $past(short_quantum));
  end

  // Settings of the bound table, fixed in the netlist so that the bucket and
  // bound arithmetic folds. Quanta are 64 or 256 bytes, one of each rule for E.
  always_comb begin
    cfg          = cfg_in;
    cfg.lat_en   = LAT_PORT >= 0;
    cfg.lat_port = LAT_PORT >= 0 ? PORT_W'(LAT_PORT) : '0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      cfg.port[p].quantum    = p < NUM_PORTS && short_quantum[p % NUM_PORTS] ? 16'd64 : 16'd256;
      cfg.port[p].byte_rate  = 16'h2000;
      cfg.port[p].byte_burst = 16'd4096;
      cfg.port[p].act_rate   = 16'hFFFF;
      cfg.port[p].act_burst  = 8'd32;
    end
  end

  // Queue occupancy behind the admit bus
  assign rq_insert = admit[0].valid && !(admit[0].req.write || admit[0].req.scrub);
  assign wq_insert = admit[0].valid && (admit[0].req.write || admit[0].req.scrub);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_used     <= '0;
      wq_used     <= '0;
      rq_count    <= '0;
      wq_count    <= '0;
      scrub_count <= '0;
    end else begin
      rq_used <= rq_used + (RQ_IDX_W + 1)'(rq_insert) - (RQ_IDX_W + 1)'(rq_release);
      wq_used <= wq_used + (WQ_IDX_W + 1)'(wq_insert) - (WQ_IDX_W + 1)'(wq_release);
      for (int p = 0; p < NUM_PORTS; p++) begin
        rq_count[p] <= rq_count[p]
            + (RQ_IDX_W + 1)'(rq_insert && admit[0].req.port == PORT_W'(p))
            - (RQ_IDX_W + 1)'(rq_release && rq_release_port == PORT_W'(p));
        wq_count[p] <= wq_count[p]
            + (WQ_IDX_W + 1)'(wq_insert && !admit[0].req.scrub && admit[0].req.port == PORT_W'(p))
            - (WQ_IDX_W + 1)'(wq_release && !wq_release_scrub && wq_release_port == PORT_W'(p));
      end
      scrub_count <= scrub_count + (WQ_IDX_W + 1)'(wq_insert && admit[0].req.scrub)
          - (WQ_IDX_W + 1)'(wq_release && wq_release_scrub);
    end
  end

  // Only a queued entry is released, at the earliest in the cycle after its insert
  always_comb begin
    if (rq_release) begin
      assume (int'(rq_release_port) < NUM_PORTS);
      assume (rq_count[rq_release_port[PORT_IDX_W-1:0]] != '0);
    end
    if (wq_release && wq_release_scrub) assume (scrub_count != '0);
    if (wq_release && !wq_release_scrub) begin
      assume (int'(wq_release_port) < NUM_PORTS);
      assume (wq_count[wq_release_port[PORT_IDX_W-1:0]] != '0);
    end
  end

  // Timing-safe state as vt_safe_ctrl moves it. On is reached only through
  // entering and with both queues empty and no insert on the admit bus, because
  // the per-port shares of the mode hold only when it starts from empty queues.
  always_ff @(posedge clk) begin
    if (started && !$past(rst_n)) begin
      assume (safe_state == SAFE_OFF);
    end else if (started) begin
      unique case ($past(safe_state))
        SAFE_OFF:      assume (safe_state inside {SAFE_OFF, SAFE_ENTERING});
        SAFE_ENTERING: assume (safe_state inside {SAFE_ENTERING, SAFE_OFF, SAFE_ON});
        SAFE_ON:       assume (safe_state inside {SAFE_ON, SAFE_LEAVING});
        default:       assume (safe_state inside {SAFE_LEAVING, SAFE_OFF});
      endcase
      if (safe_state == SAFE_ON && $past(safe_state) == SAFE_ENTERING) begin
        assume ($past(rq_used) == '0 && $past(wq_used) == '0 && !$past(admit[0].valid));
      end
    end
  end

  always_comb begin
    if (!rst_n) assume (safe_state == SAFE_OFF);
  end

  // Requests name their own port, and ACTs a port of the build
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (rd_req[p].port == PORT_W'(p) && !rd_req[p].write);
      assume (wr_req[p].port == PORT_W'(p) && wr_req[p].write && !wr_req[p].scrub);
    end
    assume (scrub_req.write && scrub_req.scrub);
    if (act_valid) assume (int'(act_port) < NUM_PORTS);
  end

endmodule
