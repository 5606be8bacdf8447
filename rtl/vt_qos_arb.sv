// Admission into one subchannel: one grant per cycle, registered into the queue's admit bus.
// The latency-class port wins whenever it is eligible, the other ports share by deficit
// round-robin in 64-byte lines, and the scrubber takes only cycles no port can use. Within a
// port the read and the write alternate when both are eligible.
module vt_qos_arb
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 8,
    parameter  int unsigned RQ_DEPTH   = 64,
    parameter  int unsigned WQ_DEPTH   = 32,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic    clk,
    input logic    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency and per-port QoS fields are read.
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Port heads for this subchannel
    input  logic    [NUM_PORTS-1:0]                 rd_valid,
    input  vt_req_t [NUM_PORTS-1:0]                 rd_req,
    output logic    [NUM_PORTS-1:0]                 rd_ready,
    input  logic    [NUM_PORTS-1:0]                 wr_valid,
    input  vt_req_t [NUM_PORTS-1:0]                 wr_req,
    input  logic    [NUM_PORTS-1:0][    LINE_W-1:0] wr_data,
    input  logic    [NUM_PORTS-1:0][LINE_BYTES-1:0] wr_strb,
    output logic    [NUM_PORTS-1:0]                 wr_ready,

    // Scrubber
    input  logic    scrub_valid,
    input  vt_req_t scrub_req,
    output logic    scrub_ready,

    // Byte tokens of every port
    input logic [NUM_PORTS-1:0] byte_ok,

    // Timing-safe mode and the port whose admission cycle this is
    input vt_safe_state_e                  safe_state,
    input logic           [PORT_IDX_W-1:0] safe_port,

    vt_admit_if.qos admit,

    // Grants of this cycle, for the byte buckets
    output logic [NUM_PORTS-1:0] grant
);

  localparam int unsigned RQ_CNT_W = RQ_IDX_W + 1;
  localparam int unsigned WQ_CNT_W = WQ_IDX_W + 1;
  localparam int unsigned QUANTUM_W = $bits(cfg.port[0].quantum);
  localparam int unsigned DEFICIT_W = QUANTUM_W + 1;
  localparam logic [DEFICIT_W-1:0] LINE_COST = DEFICIT_W'(LINE_BYTES);

  // Queue space, less the insert of this cycle. The write queue may report
  // zero free entries while an insert is under way, so compare, never subtract.
  logic [RQ_CNT_W:0] rq_need_lat;
  logic [RQ_CNT_W:0] rq_need_other;
  logic rq_space_lat;
  logic rq_space_other;
  logic wq_space;

  assign rq_need_lat = (RQ_CNT_W + 1)'(admit.valid && !admit.req.write);
  assign rq_need_other = rq_need_lat + (cfg.lat_en ? (RQ_CNT_W + 1)'(cfg.lat_reserve) : '0);
  assign rq_space_lat = (RQ_CNT_W + 1)'(admit.rq_free) > rq_need_lat;
  assign rq_space_other = (RQ_CNT_W + 1)'(admit.rq_free) > rq_need_other;
  assign wq_space = admit.wq_free > WQ_CNT_W'(admit.valid && admit.req.write);

  // Per-port occupancy of this subchannel's queues
  logic [NUM_PORTS-1:0][RQ_CNT_W-1:0] rq_count;
  logic [NUM_PORTS-1:0][WQ_CNT_W-1:0] wq_count;
  logic [NUM_PORTS-1:0] rq_room;
  logic [NUM_PORTS-1:0] wq_room;
  logic [NUM_PORTS-1:0] rq_grant;
  logic [NUM_PORTS-1:0] wq_grant;
  logic [NUM_PORTS-1:0] rq_release;
  logic [NUM_PORTS-1:0] wq_release;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_count
    assign rq_room[n] = rq_count[n] < RQ_CNT_W'(cfg.port[n].rq_cap);
    assign wq_room[n] = wq_count[n] < WQ_CNT_W'(cfg.port[n].wq_cap);
    assign rq_release[n] = admit.rq_release && admit.rq_release_port == PORT_W'(n);
    assign wq_release[n] = admit.wq_release && !admit.wq_release_scrub &&
        admit.wq_release_port == PORT_W'(n);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rq_count[n] <= '0;
        wq_count[n] <= '0;
      end else begin
        rq_count[n] <= rq_count[n] + RQ_CNT_W'(rq_grant[n]) - RQ_CNT_W'(rq_release[n]);
        wq_count[n] <= wq_count[n] + WQ_CNT_W'(wq_grant[n]) - WQ_CNT_W'(wq_release[n]);
      end
    end
  end

  // Timing-safe admission: a port goes only in its own cycle and into its own
  // share of each queue, so nothing another port does can move it
  localparam int unsigned RQ_SHARE = RQ_DEPTH / NUM_PORTS;
  localparam int unsigned WQ_SHARE = WQ_DEPTH / NUM_PORTS;

  logic safe_mode;
  logic [NUM_PORTS-1:0] safe_rd;
  logic [NUM_PORTS-1:0] safe_wr;

  assign safe_mode = safe_state != SAFE_OFF;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_safe
    logic turn;
    assign turn = safe_state == SAFE_ON && safe_port == PORT_IDX_W'(n);
    assign safe_rd[n] = turn && rd_valid[n] && byte_ok[n] && rq_count[n] < RQ_CNT_W'(RQ_SHARE);
    assign safe_wr[n] = turn && wr_valid[n] && byte_ok[n] && wq_count[n] < WQ_CNT_W'(WQ_SHARE);
  end

  // Eligibility
  logic [NUM_PORTS-1:0] is_lat;
  logic [NUM_PORTS-1:0] rd_eligible;
  logic [NUM_PORTS-1:0] wr_eligible;
  logic [NUM_PORTS-1:0] last_was_read;
  logic [NUM_PORTS-1:0] pick_read;
  logic [NUM_PORTS-1:0] drr_eligible;
  logic [NUM_PORTS-1:0] eligible;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_eligible
    assign is_lat[n] = cfg.lat_en && cfg.lat_port == PORT_W'(n);
    assign rd_eligible[n] = safe_mode ? safe_rd[n] : rd_valid[n] && rq_room[n] && byte_ok[n] &&
        (is_lat[n] ? rq_space_lat : rq_space_other);
    assign wr_eligible[n] = safe_mode ? safe_wr[n] : wr_valid[n] && wq_room[n] && byte_ok[n] && wq_space;
    assign eligible[n] = rd_eligible[n] || wr_eligible[n];
    assign pick_read[n] = rd_eligible[n] && (!wr_eligible[n] || !last_was_read[n]);
    assign drr_eligible[n] = eligible[n] && !is_lat[n];
  end

  // Latency-class port
  logic [NUM_PORTS-1:0] lat_pick;
  logic lat_grant;

  assign lat_pick  = eligible & is_lat;
  assign lat_grant = |lat_pick;

  // Deficit round-robin over the other ports
  logic [PORT_IDX_W-1:0] current;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] refilled;
  logic [NUM_PORTS-1:0] refilled_ok;
  logic [NUM_PORTS-1:0] current_onehot;
  logic current_continues;
  logic [NUM_PORTS-1:0] next_onehot;
  logic next_found;
  logic [PORT_IDX_W-1:0] next_index;
  logic [NUM_PORTS-1:0] drr_pick;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_refill
    assign refilled[n] = deficit[n] + DEFICIT_W'(cfg.port[n].quantum);
    assign refilled_ok[n] = refilled[n] >= LINE_COST;
    assign current_onehot[n] = current == PORT_IDX_W'(n);
  end

  assign current_continues = |(current_onehot & drr_eligible) && deficit[current] >= LINE_COST;

  // Next eligible port after the current one, the current one itself last
  always_comb begin
    next_onehot = '0;
    next_found  = 1'b0;
    next_index  = current;
    for (int step = 1; step <= NUM_PORTS; step++) begin
      int unsigned candidate;
      candidate = int'(current) + step;
      if (candidate >= NUM_PORTS) candidate -= NUM_PORTS;
      if (!next_found && drr_eligible[candidate]) begin
        next_found = 1'b1;
        next_index = PORT_IDX_W'(candidate);
        next_onehot[candidate] = 1'b1;
      end
    end
  end

  always_comb begin
    drr_pick = '0;
    if (!lat_grant) begin
      if (current_continues) drr_pick = current_onehot;
      else if (next_found && refilled_ok[next_index]) drr_pick = next_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
      deficit <= '0;
    end else if (!lat_grant && !safe_mode) begin
      if (current_continues) begin
        deficit[current] <= deficit[current] - LINE_COST;
      end else if (next_found) begin
        current <= next_index;
        if (!drr_eligible[current]) deficit[current] <= '0;
        deficit[next_index] <= refilled_ok[next_index] ?
            refilled[next_index] - LINE_COST : refilled[next_index];
      end
    end
  end

  // Grants
  logic scrub_pick;

  assign grant = safe_mode ? eligible : lat_pick | drr_pick;
  assign scrub_pick = !(|grant) && scrub_valid && wq_space && !safe_mode;
  assign scrub_ready = scrub_pick;
  assign rq_grant = grant & pick_read;
  assign wq_grant = grant & ~pick_read;
  assign rd_ready = rq_grant;
  assign wr_ready = wq_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_was_read <= '0;
    end else begin
      for (int n = 0; n < NUM_PORTS; n++) begin
        if (grant[n]) last_was_read[n] <= pick_read[n];
      end
    end
  end

  // Admitted request, registered
  vt_req_t chosen_req;
  logic [LINE_W-1:0] chosen_data;
  logic [LINE_BYTES-1:0] chosen_strb;

  always_comb begin
    chosen_req  = scrub_req;
    chosen_data = '0;
    chosen_strb = '0;
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (rq_grant[n]) begin
        chosen_req = rd_req[n];
        chosen_req.write = 1'b0;
      end
      if (wq_grant[n]) begin
        chosen_req = wr_req[n];
        chosen_req.write = 1'b1;
        chosen_data = wr_data[n];
        chosen_strb = wr_strb[n];
      end
      if (grant[n]) begin
        chosen_req.port = PORT_W'(n);
        chosen_req.scrub = 1'b0;
        chosen_req.lat_class = is_lat[n] && !safe_mode;
      end
    end
    if (scrub_pick) begin
      chosen_req.write = 1'b1;
      chosen_req.scrub = 1'b1;
      chosen_req.lat_class = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit.valid <= 1'b0;
    end else begin
      admit.valid <= |grant || scrub_pick;
    end
  end

  always_ff @(posedge clk) begin
    admit.req  <= chosen_req;
    admit.data <= chosen_data;
    admit.strb <= chosen_strb;
  end

endmodule
