// Formal harness for the admission arbiter of vt_qos, shrunk, with vt_qos_chk bound in it.
// Every configuration field that admission reads is a free input in every cycle.
module vt_qos_formal
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS      = 2,
    parameter  int unsigned RQ_DEPTH       = 8,
    parameter  int unsigned WQ_DEPTH       = 8,
    // With LAT_WRITES clear, CTRL.LAT_EN stays clear
    parameter  bit          LAT_WRITES     = 1'b1,
    // SCRUB_INTERVAL, or 0 for a free choice of 1 or 2 in every cycle
    parameter  int unsigned SCRUB_INTERVAL = 2,
    localparam int unsigned BURST_W        = 8,
    localparam int unsigned PORT_IDX_W     = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [ NUM_PORTS-1:0]             short_quantum,
    input logic [ NUM_PORTS-1:0]             part_quantum,
    input logic [ NUM_PORTS-1:0]             zero_quantum,
    input logic [ NUM_PORTS-1:0][RQ_IDX_W:0] rq_cap,
    input logic [ NUM_PORTS-1:0][WQ_IDX_W:0] wq_cap,
    input logic [           3:0]             lat_reserve,
    input logic                              lat_en,
    input logic [PORT_IDX_W-1:0]             lat_port,
    input logic [ NUM_PORTS-1:0]             slow_rate,
    input logic [ NUM_PORTS-1:0]             short_burst,
    input logic                              short_interval,
    input logic [ NUM_PORTS-1:0]             byte_ok_in,

    input logic           [ NUM_PORTS-1:0]                 rd_valid,
    input vt_req_t        [ NUM_PORTS-1:0]                 rd_req,
    input logic           [ NUM_PORTS-1:0]                 wr_valid,
    input vt_req_t        [ NUM_PORTS-1:0]                 wr_req,
    input logic           [ NUM_PORTS-1:0][    LINE_W-1:0] wr_data,
    input logic           [ NUM_PORTS-1:0][LINE_BYTES-1:0] wr_strb,
    input logic                                            scrub_valid,
    input vt_req_t                                         scrub_req,
    input vt_safe_state_e                                  safe_state,
    input logic           [PORT_IDX_W-1:0]                 safe_port,

    input logic              rq_release,
    input logic [PORT_W-1:0] rq_release_port,
    input logic              wq_release,
    input logic [PORT_W-1:0] wq_release_port,
    input logic              wq_release_scrub
);

  vt_admit_if admit ();

  vt_cfg_t cfg;
  logic [NUM_PORTS-1:0] rd_ready;
  logic [NUM_PORTS-1:0] wr_ready;
  logic scrub_ready;
  logic [NUM_PORTS-1:0] byte_ok;
  logic [NUM_PORTS-1:0] grant;

  logic [RQ_IDX_W:0] rq_used;
  logic [WQ_IDX_W:0] wq_used;
  logic [NUM_PORTS-1:0][RQ_IDX_W:0] rq_count;
  logic [NUM_PORTS-1:0][WQ_IDX_W:0] wq_count;
  logic [WQ_IDX_W:0] scrub_count;
  logic rq_insert;
  logic wq_insert;

  // Queue side
  assign admit.rq_free          = (RQ_IDX_W + 1)'(RQ_DEPTH) - rq_used;
  assign admit.wq_free          = (WQ_IDX_W + 1)'(WQ_DEPTH) - wq_used;
  assign admit.rq_release       = rq_release;
  assign admit.rq_release_port  = rq_release_port;
  assign admit.wq_release       = wq_release;
  assign admit.wq_release_port  = wq_release_port;
  assign admit.wq_release_scrub = wq_release_scrub;

  vt_qos_arb #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(1),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .rd_valid   (rd_valid),
      .rd_req     (rd_req),
      .rd_ready   (rd_ready),
      .wr_valid   (wr_valid),
      .wr_req     (wr_req),
      .wr_data    (wr_data),
      .wr_strb    (wr_strb),
      .wr_ready   (wr_ready),
      .scrub_valid(scrub_valid),
      .scrub_req  (scrub_req),
      .scrub_ready(scrub_ready),
      .byte_ok    (byte_ok),
      .safe_state (safe_state),
      .safe_port  (safe_port),
      .admit      (admit),
      .grant      (grant)
  );

  // Byte buckets of every port, each of which may be the latency-class port's. The
  // free ok on top stands for anything else that holds a port back.
  localparam logic signed [32:0] LINE_FP = 33'(LINE_BYTES) <<< 8;

  logic [NUM_PORTS-1:0] bucket_ok;

  assign byte_ok = bucket_ok & byte_ok_in;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bucket
    // verilator lint_off UNUSEDSIGNAL
    logic whole_lines;
    // verilator lint_on UNUSEDSIGNAL
    logic [15:0] rate_q;
    logic [15:0] burst_q;

    vt_qos_bucket #(
        .RATE_W    (16),
        .FRAC_W    (8),
        .BURST_W   (BURST_W),
        .UNIT      (LINE_BYTES),
        .MAX_DEBITS(1),
        .UNITS_W   (1)
    ) u_bucket (
        .clk    (clk),
        .rst_n  (rst_n),
        .rate   (cfg.port[p].byte_rate),
        .burst  (BURST_W'(cfg.port[p].byte_burst)),
        .debits (grant[p]),
        .ok     (bucket_ok[p]),
        .units_d(whole_lines)
    );

    // The level of this cycle was made with the previous cycle's settings
    always_ff @(posedge clk) begin
      rate_q  <= cfg.port[p].byte_rate;
      burst_q <= cfg.port[p].byte_burst;
    end

    // Helpers for the induction: the level stays between zero and the burst, ok
    // follows it, and while the port is the latency-class port the level plus the
    // lines already spent during another port's wait stays within the budget of the
    // latency-class bound
    always_comb begin
      if (rst_n) begin
        assert (33'(u_bucket.level) >= 0 && 33'(u_bucket.level) <= 33'(burst_q) <<< 8);
        assert (bucket_ok[p] == (33'(u_bucket.level) >= LINE_FP));
      end
    end

    for (genvar m = 0; m < NUM_PORTS; m++) begin : g_spent
      if (m != p) begin : g_other
        for (genvar d = 0; d < 2; d++) begin : g_dir
          always_comb begin
            if (rst_n && u_arb.is_lat[p] && u_arb.u_qos_chk.g_wait[m].g_dir[d].dir_waiting) begin
              assert (33'(u_arb.u_qos_chk.g_wait[m].g_dir[d].wait_lat) * LINE_FP + 33'(u_bucket.level) <=
                      (33'(burst_q) <<< 8) +
                      33'(rate_q) * (33'(u_arb.u_qos_chk.g_wait[m].g_dir[d].wait_cycles) + 1));
            end
          end
        end
      end
    end
  end

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // Configuration, free in every cycle: quanta of 64 or 128 bytes, one on each side of
  // the 128-byte rule of E_n, 32 bytes, whose turns end without a grant every other
  // round, or 0, whose turns never grant; byte rates of 8 or 16 bytes per cycle and
  // bursts of one or two lines, any caps and LAT_RESERVE, and the latency class on any
  // port or off
  logic [NUM_PORTS-1:0][15:0] quantum;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      quantum[p] = short_quantum[p] ? 16'd64 : 16'd128;
      if (part_quantum[p]) quantum[p] = 16'd32;
      if (zero_quantum[p]) quantum[p] = 16'd0;
    end
  end

  always_comb begin
    cfg = '0;
    cfg.lat_en = LAT_WRITES && lat_en;
    cfg.lat_port = PORT_W'(lat_port);
    cfg.lat_reserve = lat_reserve;
    cfg.scrub_interval_cyc = SCRUB_INTERVAL != 0 ? LONG_CYC_W'(SCRUB_INTERVAL) :
        short_interval ? LONG_CYC_W'(1) : LONG_CYC_W'(2);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].quantum    = quantum[p];
      cfg.port[p].byte_rate  = slow_rate[p] ? 16'h0800 : 16'h1000;
      cfg.port[p].byte_burst = short_burst[p] ? 16'd64 : 16'd128;
      cfg.port[p].rq_cap     = rq_cap[p];
      cfg.port[p].wq_cap     = wq_cap[p];
    end
  end

  // Queue occupancy behind the admit bus
  assign rq_insert = admit.valid && !(admit.req.write || admit.req.scrub);
  assign wq_insert = admit.valid && (admit.req.write || admit.req.scrub);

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
            + (RQ_IDX_W + 1)'(rq_insert && admit.req.port == PORT_W'(p))
            - (RQ_IDX_W + 1)'(rq_release && rq_release_port == PORT_W'(p));
        wq_count[p] <= wq_count[p]
            + (WQ_IDX_W + 1)'(wq_insert && !admit.req.scrub && admit.req.port == PORT_W'(p))
            - (WQ_IDX_W + 1)'(wq_release && !wq_release_scrub && wq_release_port == PORT_W'(p));
      end
      scrub_count <= scrub_count + (WQ_IDX_W + 1)'(wq_insert && admit.req.scrub)
          - (WQ_IDX_W + 1)'(wq_release && wq_release_scrub);
    end
  end

  // Helpers for the induction: the queue model agrees with the arbiter's own counts,
  // which also hold the insert on the admit bus
  always_comb begin
    if (rst_n) begin
      assert (rq_used <= (RQ_IDX_W + 1)'(RQ_DEPTH) && wq_used <= (WQ_IDX_W + 1)'(WQ_DEPTH));
      assert (32'(rq_used) == 32'(rq_count[0]) + 32'(rq_count[1]));
      assert (32'(wq_used) == 32'(wq_count[0]) + 32'(wq_count[1]) + 32'(scrub_count));
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (u_arb.rq_count[p] == rq_count[p] + (RQ_IDX_W + 1)'(rq_insert && admit.req.port == PORT_W'(p)));
        assert (u_arb.wq_count[p] == wq_count[p]
            + (WQ_IDX_W + 1)'(wq_insert && !admit.req.scrub && admit.req.port == PORT_W'(p)));
      end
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
      unique case ($past(
          safe_state
      ))
        SAFE_OFF:      assume (safe_state inside {SAFE_OFF, SAFE_ENTERING});
        SAFE_ENTERING: assume (safe_state inside {SAFE_ENTERING, SAFE_OFF, SAFE_ON});
        SAFE_ON:       assume (safe_state inside {SAFE_ON, SAFE_LEAVING});
        default:       assume (safe_state inside {SAFE_LEAVING, SAFE_OFF});
      endcase
      if (safe_state == SAFE_ON && $past(safe_state) == SAFE_ENTERING) begin
        assume ($past(rq_used) == '0 && $past(wq_used) == '0 && !$past(admit.valid));
      end
    end
  end

  always_comb begin
    if (!rst_n) assume (safe_state == SAFE_OFF);
  end

  // Requests name their own port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (rd_req[p].port == PORT_W'(p) && !rd_req[p].write);
      assume (wr_req[p].port == PORT_W'(p) && wr_req[p].write && !wr_req[p].scrub);
    end
    assume (scrub_req.write && scrub_req.scrub);
  end

endmodule
