// Admission into one subchannel: one grant per cycle, registered into the queue's admit bus.
// The latency-class port wins whenever it is eligible, the other ports share by deficit
// round-robin in 64-byte lines with a port's read and write alternating, and the scrubber
// takes the cycles in which no port is eligible. A scrub left waiting for SCRUB_INTERVAL
// cycles becomes overdue and then goes ahead of every port as soon as the write queue has
// room for it. Every queue keeps one entry per other port free for ports that hold none of
// it. The grant is the ports' ready in the same cycle, so every other term of it is worked
// out a cycle ahead from the next state and held in flops.
module vt_qos_arb
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 8,
    // verilator lint_off UNUSEDPARAM
    // Read by the bound checker only
    parameter  int unsigned NUM_SUBCH  = 2,
    // verilator lint_on UNUSEDPARAM
    parameter  int unsigned RQ_DEPTH   = 64,
    parameter  int unsigned WQ_DEPTH   = 32,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic    clk,
    input logic    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency, scrub interval and per-port QoS fields are read.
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
  localparam int unsigned RQ_CAP_W = $bits(cfg.port[0].rq_cap);
  localparam int unsigned WQ_CAP_W = $bits(cfg.port[0].wq_cap);
  localparam int unsigned DEFICIT_W = QUANTUM_W + 1;
  localparam logic [DEFICIT_W-1:0] LINE_COST = DEFICIT_W'(LINE_BYTES);

  // Configuration copies. The latency enable and the caps are read by the bound
  // checker only, because admission works from the terms of the next cycle below.
  // verilator lint_off UNUSEDSIGNAL
  logic                                lat_en;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_PORTS-1:0]                is_lat;
  logic [NUM_PORTS-1:0][QUANTUM_W-1:0] quantum;
  logic [NUM_PORTS-1:0][ RQ_CAP_W-1:0] rq_cap;
  logic [NUM_PORTS-1:0][ WQ_CAP_W-1:0] wq_cap;

  // Register reset values (CTRL.LAT_EN clear, QOS_QUANTUM 256, whole queues)
  localparam logic [QUANTUM_W-1:0] QUANTUM_RESET = QUANTUM_W'(256);

  // The scrub interval and the deficit caps are taken from cfg itself, so that a write
  // leaves neither the overdue timer nor a deficit past its new limit in the cycle the
  // copies load. Both are compared without a subtraction in front, which would sit in the
  // path from cfg to the timer and the deficits.
  logic [LONG_CYC_W-1:0] scrub_interval;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit_top;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit_cap;

  assign scrub_interval = cfg.scrub_interval_cyc == '0 ? LONG_CYC_W'(1) : cfg.scrub_interval_cyc;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_cap
    assign deficit_top[n] = DEFICIT_W'(cfg.port[n].quantum);
    assign deficit_cap[n] = cfg.port[n].quantum > QUANTUM_W'(LINE_BYTES) ?
        deficit_top[n] - 1'b1 : LINE_COST - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_en      <= 1'b0;
      is_lat      <= '0;
      for (int n = 0; n < NUM_PORTS; n++) begin
        quantum[n] <= QUANTUM_RESET;
        rq_cap[n]  <= RQ_CAP_W'(RQ_DEPTH);
        wq_cap[n]  <= WQ_CAP_W'(WQ_DEPTH);
      end
    end else begin
      lat_en      <= cfg.lat_en;
      for (int n = 0; n < NUM_PORTS; n++) begin
        is_lat[n]  <= cfg.lat_en && cfg.lat_port == PORT_W'(n);
        quantum[n] <= cfg.port[n].quantum;
        rq_cap[n]  <= cfg.port[n].rq_cap;
        wq_cap[n]  <= cfg.port[n].wq_cap;
      end
    end
  end

  logic safe_mode;

  assign safe_mode = safe_state != SAFE_OFF;

  // Queue free counts, rebuilt from the previous cycle's count, insert and release. We
  // keep our own copy because the queue's count arrives too late to reach the ports'
  // ready in the same cycle. The read queue's count is registered for the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic [RQ_CNT_W:0] rq_free;
  // verilator lint_on UNUSEDSIGNAL
  logic [WQ_CNT_W:0] wq_free;
  logic [RQ_CNT_W:0] rq_free_d;
  logic [WQ_CNT_W:0] wq_free_d;
  logic rq_insert;
  logic wq_insert;

  assign rq_insert = admit.valid && !(admit.req.write || admit.req.scrub);
  assign wq_insert = admit.valid && (admit.req.write || admit.req.scrub);
  assign rq_free_d = (RQ_CNT_W + 1)'(admit.rq_free) - (RQ_CNT_W + 1)'(rq_insert) +
      (RQ_CNT_W + 1)'(admit.rq_release);
  assign wq_free_d = (WQ_CNT_W + 1)'(admit.wq_free) - (WQ_CNT_W + 1)'(wq_insert) +
      (WQ_CNT_W + 1)'(admit.wq_release);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_free <= (RQ_CNT_W + 1)'(RQ_DEPTH);
      wq_free <= (WQ_CNT_W + 1)'(WQ_DEPTH);
    end else begin
      rq_free <= rq_free_d;
      wq_free <= wq_free_d;
    end
  end

  // Overdue scrub, flagged at the end of its SCRUB_INTERVAL-th cycle of waiting. The age
  // counts the cycles waited before this one and stops at the interval. Both compare with
  // the interval being loaded, so a lowered interval makes a long wait overdue at once,
  // and an overdue scrub stays overdue.
  logic [LONG_CYC_W-1:0] scrub_age;
  logic [LONG_CYC_W:0] scrub_waited;
  logic scrub_waits;
  logic scrub_overdue;
  logic scrub_overdue_d;
  logic scrub_halfway;
  logic scrub_halfway_d;
  logic scrub_due;

  assign scrub_waits = scrub_valid && !scrub_ready;
  assign scrub_waited = (LONG_CYC_W + 1)'(scrub_age) + 1'b1;
  assign scrub_due = scrub_waited >= (LONG_CYC_W + 1)'(scrub_interval);
  assign scrub_overdue_d = scrub_waits && (scrub_overdue || scrub_due);

  // Half the interval, for the ports' write reserve
  assign scrub_halfway_d = scrub_waits &&
      (scrub_halfway || {scrub_waited, 1'b0} >= (LONG_CYC_W + 2)'(scrub_interval));

  always_ff @(posedge clk) begin
    if (!rst_n || !scrub_waits) begin
      scrub_age <= '0;
    end else if (scrub_overdue_d) begin
      scrub_age <= scrub_interval;
    end else begin
      scrub_age <= scrub_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_overdue <= 1'b0;
      scrub_halfway <= 1'b0;
    end else begin
      scrub_overdue <= scrub_overdue_d;
      scrub_halfway <= scrub_halfway_d;
    end
  end

  // Room for a scrub, less the insert of this cycle. The write queue may report zero
  // free entries while an insert is under way, so compare, never subtract. The scrubber
  // leaves NUM_PORTS entries, because every port may hold none of the write queue while
  // scrubs fill it.
  localparam int unsigned PORT_RESERVE = NUM_PORTS - 1;

  logic [WQ_CNT_W:0] wq_need_scrub;
  logic wq_space_scrub;

  assign wq_need_scrub = (WQ_CNT_W + 1)'(wq_insert) + (WQ_CNT_W + 1)'(PORT_RESERVE + 1);
  assign wq_space_scrub = wq_free > wq_need_scrub;

  // Per-port occupancy of this subchannel's queues
  logic [NUM_PORTS-1:0][RQ_CNT_W-1:0] rq_count;
  logic [NUM_PORTS-1:0][WQ_CNT_W-1:0] wq_count;
  logic [NUM_PORTS-1:0][RQ_CNT_W-1:0] rq_count_d;
  logic [NUM_PORTS-1:0][WQ_CNT_W-1:0] wq_count_d;
  logic [NUM_PORTS-1:0] rq_grant;
  logic [NUM_PORTS-1:0] wq_grant;
  logic [NUM_PORTS-1:0] rq_release;
  logic [NUM_PORTS-1:0] wq_release;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_count
    assign rq_release[n] = admit.rq_release && admit.rq_release_port == PORT_W'(n);
    assign wq_release[n] = admit.wq_release && !admit.wq_release_scrub &&
        admit.wq_release_port == PORT_W'(n);
    assign rq_count_d[n] = rq_count[n] + RQ_CNT_W'(rq_grant[n]) - RQ_CNT_W'(rq_release[n]);
    assign wq_count_d[n] = wq_count[n] + WQ_CNT_W'(wq_grant[n]) - WQ_CNT_W'(wq_release[n]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rq_count[n] <= '0;
        wq_count[n] <= '0;
      end else begin
        rq_count[n] <= rq_count_d[n];
        wq_count[n] <= wq_count_d[n];
      end
    end
  end

  // Admission terms, loaded from the next cycle's terms at the end of the module.
  // rd_open says that a read of the port has room in the queue and under its reserves,
  // rd_lead that the port's turn or class also lets it be granted, rd_ahead[n][m] that
  // port m's read, if eligible, goes before port n, and rq_share that the port has room
  // in its timing-safe share.
  logic [NUM_PORTS-1:0] rd_open;
  logic [NUM_PORTS-1:0] wr_open;
  logic [NUM_PORTS-1:0] rd_lead;
  logic [NUM_PORTS-1:0] wr_lead;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rd_ahead;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] wr_ahead;
  logic [NUM_PORTS-1:0] rq_share;
  logic [NUM_PORTS-1:0] wq_share;

  // Timing-safe admission: a port goes only in its own cycle and into its own
  // share of each queue, so nothing another port does can move it
  localparam int unsigned RQ_SHARE = RQ_DEPTH / NUM_PORTS;
  localparam int unsigned WQ_SHARE = WQ_DEPTH / NUM_PORTS;

  logic [NUM_PORTS-1:0] last_was_read;
  logic [NUM_PORTS-1:0] safe_rd;
  logic [NUM_PORTS-1:0] safe_wr;
  logic [NUM_PORTS-1:0] safe_pick_read;
  logic [NUM_PORTS-1:0] safe_rq_grant;
  logic [NUM_PORTS-1:0] safe_wq_grant;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_safe
    logic turn;
    assign turn = safe_state == SAFE_ON && safe_port == PORT_IDX_W'(n);
    assign safe_rd[n] = turn && rd_valid[n] && byte_ok[n] && rq_share[n];
    assign safe_wr[n] = turn && wr_valid[n] && byte_ok[n] && wq_share[n];
    assign safe_pick_read[n] = safe_rd[n] && (!safe_wr[n] || !last_was_read[n]);
    assign safe_rq_grant[n] = safe_pick_read[n];
    assign safe_wq_grant[n] = safe_wr[n] && !safe_pick_read[n];
  end

  // Eligibility outside timing-safe mode
  logic [NUM_PORTS-1:0] rd_ok;
  logic [NUM_PORTS-1:0] wr_ok;
  logic [NUM_PORTS-1:0] drr_eligible;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_eligible
    assign rd_ok[n] = rd_valid[n] && byte_ok[n] && rd_open[n];
    assign wr_ok[n] = wr_valid[n] && byte_ok[n] && wr_open[n];
    assign drr_eligible[n] = (rd_ok[n] || wr_ok[n]) && !is_lat[n];
  end

  // An overdue scrub with room takes the cycle from every port. Only registered terms
  // go into the ports' grants, so a scrub request withdrawn in this cycle still takes
  // it, and timing-safe mode is applied where the grants are chosen.
  logic scrub_first;

  assign scrub_first = scrub_overdue && wq_space_scrub;

  // Latency-class port
  logic [NUM_PORTS-1:0] lat_pick;
  logic lat_grant;

  assign lat_pick  = (rd_ok | wr_ok) & is_lat;
  assign lat_grant = |lat_pick && !scrub_first;

  // Grants. The latency-class port is placed ahead of the turn order of the
  // round-robin below.
  logic [NUM_PORTS-1:0] beaten;
  logic [NUM_PORTS-1:0] normal_rq_grant;
  logic [NUM_PORTS-1:0] normal_wq_grant;
  logic scrub_pick;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_grant
    assign beaten[n] = |(byte_ok & ((rd_valid & rd_ahead[n]) | (wr_valid & wr_ahead[n])));
    assign normal_rq_grant[n] = rd_valid[n] && byte_ok[n] && rd_lead[n] &&
        !(wr_ok[n] && last_was_read[n]) && !beaten[n];
    assign normal_wq_grant[n] = wr_valid[n] && byte_ok[n] && wr_lead[n] &&
        !(rd_ok[n] && !last_was_read[n]) && !beaten[n];
  end

  assign rq_grant = safe_mode ? safe_rq_grant : normal_rq_grant;
  assign wq_grant = safe_mode ? safe_wq_grant : normal_wq_grant;
  assign grant = rq_grant | wq_grant;

  // Otherwise the scrubber goes only when no port is eligible. Waiting for the
  // round-robin outcome as well, to also use the cycles in which the first eligible
  // port lacks the deficit for a line, makes scrub_ready miss timing.
  assign scrub_pick = (scrub_overdue || !(|(rd_ok | wr_ok))) && scrub_valid && wq_space_scrub &&
      !safe_mode;
  assign scrub_ready = scrub_pick;
  assign rd_ready = rq_grant;
  assign wr_ready = wq_grant;

  // Deficit round-robin over the other ports. The turn order starts at the
  // current port while its deficit covers another line, else at the port after
  // it, and the first eligible port in that order goes if its deficit and
  // quantum cover a line. The round-robin state changes only in cycles without
  // a latency-class grant, so no eligible port is then of the latency class,
  // and a port that nobody beats is the first eligible one in the turn order.
  logic [PORT_IDX_W-1:0] current;
  logic [PORT_IDX_W-1:0] current_d;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] deficit_d;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] refilled;
  logic [NUM_PORTS-1:0] refilled_ok;
  logic current_ok;
  logic [NUM_PORTS-1:0] next_onehot;
  logic next_found;
  logic [PORT_IDX_W-1:0] next_index;
  logic current_continues;

  // Candidate deficits, each cut to the cap of the quantum being loaded, so that the late
  // selects below only choose among them
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] kept;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] spent;
  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] started;

  // A deficit at or above both the new quantum and a line is cut to the larger less one.
  // Where a line is taken off, the compare is made before the subtraction.
  localparam logic [DEFICIT_W-1:0] TWO_LINES = DEFICIT_W'(2 * LINE_BYTES);

  logic [NUM_PORTS-1:0][DEFICIT_W-1:0] top_plus_line;
  logic [NUM_PORTS-1:0] kept_over;
  logic [NUM_PORTS-1:0] spent_over;
  logic [NUM_PORTS-1:0] started_over;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_refill
    assign refilled[n] = deficit[n] + DEFICIT_W'(quantum[n]);
    assign refilled_ok[n] = refilled[n] >= LINE_COST;
    assign top_plus_line[n] = deficit_top[n] + LINE_COST;
    assign kept_over[n] = deficit[n] >= deficit_top[n] && deficit[n] >= LINE_COST;
    assign spent_over[n] = deficit[n] >= top_plus_line[n] && deficit[n] >= TWO_LINES;
    assign started_over[n] = refilled[n] >= top_plus_line[n] && refilled[n] >= TWO_LINES;
    assign kept[n] = kept_over[n] ? deficit_cap[n] : deficit[n];
    assign spent[n] = spent_over[n] ? deficit_cap[n] : deficit[n] - LINE_COST;
    assign started[n] = !refilled_ok[n] ? refilled[n] :
        started_over[n] ? deficit_cap[n] : refilled[n] - LINE_COST;
  end

  assign current_ok = deficit[current] >= LINE_COST;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_order
    assign next_onehot[n] = drr_eligible[n] && !beaten[n];
  end

  assign next_found = |drr_eligible;
  assign current_continues = current_ok && next_onehot[current];

  always_comb begin
    next_index = current;
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (next_onehot[n]) next_index = PORT_IDX_W'(n);
    end
  end

  always_comb begin
    current_d = current;
    deficit_d = kept;
    if (!lat_grant && !safe_mode && !scrub_first) begin
      if (current_continues) begin
        deficit_d[current] = spent[current];
      end else if (next_found) begin
        current_d = next_index;
        if (!drr_eligible[current]) deficit_d[current] = '0;
        deficit_d[next_index] = started[next_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
      deficit <= '0;
    end else begin
      current <= current_d;
      deficit <= deficit_d;
    end
  end

  // Eligibility in either mode, read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] rd_eligible;
  logic [NUM_PORTS-1:0] wr_eligible;
  logic [NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0] rq_room;
  logic [NUM_PORTS-1:0] wq_room;
  logic [NUM_PORTS-1:0] rq_holds;
  logic [NUM_PORTS-1:0] wq_holds;
  // verilator lint_on UNUSEDSIGNAL

  assign rd_eligible = safe_mode ? safe_rd : rd_ok;
  assign wr_eligible = safe_mode ? safe_wr : wr_ok;
  assign eligible = rd_eligible | wr_eligible;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_room
    assign rq_room[n] = rq_count[n] < RQ_CNT_W'(rq_cap[n]);
    assign wq_room[n] = wq_count[n] < WQ_CNT_W'(wq_cap[n]);
    assign rq_holds[n] = rq_count[n] != '0;
    assign wq_holds[n] = wq_count[n] != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_was_read <= '0;
    end else begin
      for (int n = 0; n < NUM_PORTS; n++) begin
        if (grant[n]) last_was_read[n] <= rq_grant[n];
      end
    end
  end

  // Admitted request, registered. The request and data are selected by the
  // granted port's index rather than by the grant bits themselves, and the scrub
  // request whenever no port is granted, because the wide select trees would
  // otherwise sit between the grant and the ready outputs.
  logic [PORT_IDX_W-1:0] grant_index;
  logic grant_write;
  vt_req_t chosen_req;
  logic [LINE_W-1:0] chosen_data;
  logic [LINE_BYTES-1:0] chosen_strb;
  logic insert_d;
  logic insert_write_d;

  always_comb begin
    grant_index = '0;
    for (int n = 0; n < NUM_PORTS; n++) begin
      if (grant[n]) grant_index |= PORT_IDX_W'(n);
    end
  end

  assign grant_write = |wq_grant;

  always_comb begin
    chosen_req = grant_write ? wr_req[grant_index] : rd_req[grant_index];
    chosen_data = grant_write ? wr_data[grant_index] : '0;
    chosen_strb = grant_write ? wr_strb[grant_index] : '0;
    chosen_req.write = grant_write;
    chosen_req.port = PORT_W'(grant_index);
    chosen_req.scrub = 1'b0;
    chosen_req.lat_class = is_lat[grant_index] && !safe_mode;
    if (!(|grant)) begin
      chosen_req = scrub_req;
      chosen_req.write = 1'b1;
      chosen_req.scrub = 1'b1;
      chosen_req.lat_class = 1'b0;
    end
  end

  // Insert of the next cycle and whether it goes to the write queue
  assign insert_d = |grant || scrub_pick;
  assign insert_write_d = grant_write || !(|grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit.valid <= 1'b0;
    end else begin
      admit.valid <= insert_d;
    end
  end

  always_ff @(posedge clk) begin
    admit.req  <= chosen_req;
    admit.data <= chosen_data;
    admit.strb <= chosen_strb;
  end

  // Next cycle's terms, from the next state and the configuration being loaded

  // Queue space, less the next cycle's insert. A port that already holds entries
  // of a queue leaves NUM_PORTS - 1 entries free for the ports that hold none.
  // Once a scrub has waited half its interval, a port that holds write-queue
  // entries also leaves the scrub's entry, so an overdue scrub needs only the
  // next release.
  logic rq_insert_d;
  logic wq_insert_d;
  logic [RQ_CNT_W:0] rq_need_lat_d;
  logic [RQ_CNT_W:0] rq_need_other_d;
  logic [RQ_CNT_W:0] rq_need_more_d;
  logic [WQ_CNT_W:0] wq_need_d;
  logic [WQ_CNT_W:0] wq_need_more_d;
  logic [WQ_CNT_W:0] wq_need_scrub_d;
  logic rq_space_lat_d;
  logic rq_space_other_d;
  logic rq_space_more_d;
  logic wq_space_d;
  logic wq_space_more_d;
  logic wq_space_scrub_d;
  logic scrub_first_d;

  assign rq_insert_d = insert_d && !insert_write_d;
  assign wq_insert_d = insert_d && insert_write_d;
  assign rq_need_lat_d = (RQ_CNT_W + 1)'(rq_insert_d);
  assign rq_need_other_d = rq_need_lat_d + (cfg.lat_en ? (RQ_CNT_W + 1)'(cfg.lat_reserve) : '0);
  assign rq_need_more_d = rq_need_other_d + (RQ_CNT_W + 1)'(PORT_RESERVE);
  assign rq_space_lat_d = rq_free_d > rq_need_lat_d;
  assign rq_space_other_d = rq_free_d > rq_need_other_d;
  assign rq_space_more_d = rq_free_d > rq_need_more_d;
  assign wq_need_d = (WQ_CNT_W + 1)'(wq_insert_d);
  assign wq_need_more_d = wq_need_d + (WQ_CNT_W + 1)'(PORT_RESERVE);
  assign wq_need_scrub_d = wq_need_more_d + 1'b1;
  assign wq_space_d = wq_free_d > wq_need_d;
  assign wq_space_more_d = wq_free_d > wq_need_more_d;
  assign wq_space_scrub_d = wq_free_d > wq_need_scrub_d;
  assign scrub_first_d = scrub_overdue_d && wq_space_scrub_d;

  // Per-port room and turn
  logic [NUM_PORTS-1:0] is_lat_d;
  logic [NUM_PORTS-1:0] rd_open_d;
  logic [NUM_PORTS-1:0] wr_open_d;
  logic [NUM_PORTS-1:0] rd_lead_d;
  logic [NUM_PORTS-1:0] wr_lead_d;
  logic [NUM_PORTS-1:0] rq_share_d;
  logic [NUM_PORTS-1:0] wq_share_d;
  logic [NUM_PORTS-1:0] deficit_ok_d;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_next
    logic rq_holds_d;
    logic wq_holds_d;
    logic [DEFICIT_W-1:0] refilled_d;
    logic port_ok_d;

    assign is_lat_d[n] = cfg.lat_en && cfg.lat_port == PORT_W'(n);
    assign rq_holds_d = rq_count_d[n] != '0;
    assign wq_holds_d = wq_count_d[n] != '0;
    assign rd_open_d[n] = rq_count_d[n] < RQ_CNT_W'(cfg.port[n].rq_cap) &&
        (is_lat_d[n] ? rq_space_lat_d : (rq_holds_d ? rq_space_more_d : rq_space_other_d));
    assign wr_open_d[n] = wq_count_d[n] < WQ_CNT_W'(cfg.port[n].wq_cap) &&
        (!wq_holds_d ? wq_space_d : scrub_halfway_d ? wq_space_scrub_d :
         is_lat_d[n] ? wq_space_d : wq_space_more_d);
    assign refilled_d = deficit_d[n] + DEFICIT_W'(cfg.port[n].quantum);
    assign port_ok_d = (is_lat_d[n] || refilled_d >= LINE_COST) && !scrub_first_d;
    assign rd_lead_d[n] = rd_open_d[n] && port_ok_d;
    assign wr_lead_d[n] = wr_open_d[n] && port_ok_d;
    assign rq_share_d[n] = rq_count_d[n] < RQ_CNT_W'(RQ_SHARE);
    assign wq_share_d[n] = wq_count_d[n] < WQ_CNT_W'(WQ_SHARE);
    assign deficit_ok_d[n] = deficit_d[n] >= LINE_COST;
  end

  // Turn order, with the latency-class port ahead of it
  function automatic logic [NUM_PORTS-1:0][NUM_PORTS-1:0] turn_order(
      input logic [PORT_IDX_W-1:0] first, input logic [NUM_PORTS-1:0] lat);
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order;
    for (int n = 0; n < NUM_PORTS; n++) begin
      for (int m = 0; m < NUM_PORTS; m++) begin
        int unsigned n_place;
        int unsigned m_place;
        n_place = (n >= int'(first)) ? n - int'(first) : n + NUM_PORTS - int'(first);
        m_place = (m >= int'(first)) ? m - int'(first) : m + NUM_PORTS - int'(first);
        order[n][m] = !lat[n] && (lat[m] || m_place < n_place);
      end
    end
    return order;
  endfunction

  logic [PORT_IDX_W-1:0] first_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] rd_ahead_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] wr_ahead_d;

  assign first_d = deficit_ok_d[current_d] ? current_d :
      (32'(current_d) + 1 >= NUM_PORTS) ? '0 : current_d + 1'b1;
  assign order_d = turn_order(first_d, is_lat_d);

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_ahead
    assign rd_ahead_d[n] = order_d[n] & rd_open_d;
    assign wr_ahead_d[n] = order_d[n] & wr_open_d;
  end

  // Reset values are those of the reset state. Its queues are empty, no port is of the
  // latency class and every deficit is zero with a quantum of 256 bytes, so every port
  // is open and leads, and the turn order starts at port 1.
  localparam logic [PORT_IDX_W-1:0] FIRST_RESET = PORT_IDX_W'(NUM_PORTS > 1 ? 1 : 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_open  <= '1;
      wr_open  <= '1;
      rd_lead  <= '1;
      wr_lead  <= '1;
      rd_ahead <= turn_order(FIRST_RESET, '0);
      wr_ahead <= turn_order(FIRST_RESET, '0);
      rq_share <= RQ_SHARE > 0 ? '1 : '0;
      wq_share <= WQ_SHARE > 0 ? '1 : '0;
    end else begin
      rd_open  <= rd_open_d;
      wr_open  <= wr_open_d;
      rd_lead  <= rd_lead_d;
      wr_lead  <= wr_lead_d;
      rd_ahead <= rd_ahead_d;
      wr_ahead <= wr_ahead_d;
      rq_share <= rq_share_d;
      wq_share <= wq_share_d;
    end
  end

endmodule
