// Admission checks on one subchannel arbiter, bound into every vt_qos_arb
module vt_qos_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency and per-port QoS fields are read.
    input vt_cfg_t                 cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [NUM_PORTS-1:0] eligible,
    input logic    [NUM_PORTS-1:0] rd_valid,
    input logic    [NUM_PORTS-1:0] wr_valid,
    input logic    [NUM_PORTS-1:0] rd_eligible,
    input logic    [NUM_PORTS-1:0] wr_eligible,
    input logic    [NUM_PORTS-1:0] rq_room,
    input logic    [NUM_PORTS-1:0] wq_room,
    input logic    [NUM_PORTS-1:0] rq_holds,
    input logic    [NUM_PORTS-1:0] wq_holds,
    input logic    [NUM_PORTS-1:0] byte_ok,
    input logic                    lat_en,
    input logic    [NUM_PORTS-1:0] is_lat,
    input logic    [NUM_PORTS-1:0] grant,
    input logic    [NUM_PORTS-1:0] rq_grant,
    input logic    [NUM_PORTS-1:0] wq_grant,
    input logic                    lat_grant,
    input logic                    scrub_pick,
    input logic                    scrub_valid,
    input logic                    scrub_room,
    input logic    [   RQ_IDX_W:0] rq_free,
    input logic    [   WQ_IDX_W:0] wq_free,
    input logic    [ RQ_IDX_W+1:0] rq_free_copy,
    input logic    [ WQ_IDX_W+1:0] wq_free_copy,
    input logic                    insert_valid,
    input logic                    insert_write,
    input logic                    safe_mode
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned BOUND_W = 32;
  localparam int unsigned RATE_ONE_LINE = LINE_BYTES << 8;
  localparam int unsigned OVERDRAFT = (NUM_SUBCH - 1) * RATE_ONE_LINE;

  // The arbiter's own free counts follow the queue's
  f_rq_free_copy :
  assert property (@(posedge clk) !rst_n || int'(rq_free_copy) == int'(rq_free));
  f_wq_free_copy :
  assert property (@(posedge clk) !rst_n || int'(wq_free_copy) == int'(wq_free));

  // At most one admission per cycle, and never into a full queue
  f_one_grant :
  assert property (@(posedge clk) !rst_n || $countones({grant, scrub_pick}) <= 1);
  // A grant needs a free entry beyond the insert already under way
  f_rq_space :
  assert property (@(posedge clk) !rst_n || rq_grant == '0 || int'(rq_free) > int'(insert_valid && !insert_write));
  f_wq_space :
  assert property (@(posedge clk) !rst_n || wq_grant == '0 && !scrub_pick || int'(wq_free) > int'(insert_valid && insert_write));
  f_scrub_alone :
  assert property (@(posedge clk) !rst_n || !scrub_pick || grant == '0);
  // A waiting scrub with room takes every cycle in which no port is eligible
  f_scrub_idle :
  assert property (@(posedge clk) !rst_n || safe_mode || !scrub_valid || !scrub_room ||
                   eligible != '0 || scrub_pick);

  // Turn length of each port in grants: floor((quantum + 63) / 64)
  logic [NUM_PORTS-1:0][COUNT_W-1:0] turn;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_turn
    assign turn[n] = COUNT_W'(({1'b0, cfg.port[n].quantum} + 17'(LINE_BYTES - 1)) >> 6);
  end

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_wait
    logic [COUNT_W-1:0] drr_bound;
    logic [BOUND_W-1:0] lat_bound;
    logic [BOUND_W-1:0] bound;
    logic bounded;
    logic waiting;
    logic [COUNT_W-1:0] other_count;
    logic [COUNT_W-1:0] lat_count;
    logic [COUNT_W-1:0] cycle_count;
    logic [PRODUCT_W-1:0] lat_spent;
    logic [PRODUCT_W-1:0] lat_budget;
    logic [PRODUCT_W-1:0] lat_rate;

    // Grants to the other ports' turns, and the latency port's bucket over the wait
    always_comb begin
      drr_bound = '0;
      lat_rate  = '0;
      for (int m = 0; m < NUM_PORTS; m++) begin
        if (m != n && !is_lat[m]) drr_bound += turn[m];
        if (is_lat[m]) lat_rate = PRODUCT_W'(cfg.port[m].byte_rate);
      end
    end

    always_comb begin
      lat_budget = '0;
      for (int m = 0; m < NUM_PORTS; m++) begin
        if (is_lat[m]) begin
          lat_budget = (PRODUCT_W'(cfg.port[m].byte_burst) << 8) + PRODUCT_W'(OVERDRAFT);
        end
      end
    end

    // Closed form of the latency term, for the simulation check only
    always_comb begin
      bounded   = 1'b1;
      lat_bound = '0;
      if (|is_lat) begin
        if (lat_rate >= PRODUCT_W'(RATE_ONE_LINE)) bounded = 1'b0;
        else
          lat_bound = BOUND_W'((lat_budget + lat_rate * PRODUCT_W'(drr_bound + 1)) /
                               (PRODUCT_W'(RATE_ONE_LINE) - lat_rate));
      end
      bound = BOUND_W'(drr_bound) + lat_bound;
    end

    // Grants to other requesters since this port's request became eligible. The
    // bounds hold for the round-robin only, not for the fixed admission cycles
    // of timing-safe mode.
    assign waiting = eligible[n] && !is_lat[n] && cfg.port[n].quantum >= 16'(LINE_BYTES) &&
        !safe_mode;

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || grant[n]) begin
        other_count <= '0;
        lat_count   <= '0;
        cycle_count <= '0;
      end else begin
        other_count <= other_count + COUNT_W'((|grant && !lat_grant) || scrub_pick);
        lat_count   <= lat_count + COUNT_W'(lat_grant);
        cycle_count <= cycle_count + 1'b1;
      end
    end

    assign lat_spent = PRODUCT_W'(lat_count) * PRODUCT_W'(RATE_ONE_LINE);

    // One-expression forms for the formal flow
    f_other_grants :
    assert property (@(posedge clk) !rst_n || !waiting || other_count <= drr_bound);
    f_lat_spent :
    assert property (@(posedge clk) !rst_n || !waiting ||
                     lat_spent <= lat_budget + lat_rate * PRODUCT_W'(cycle_count + 1));
    f_wait_bound :
    assert property (@(posedge clk) !rst_n || !waiting || !bounded ||
                     other_count + lat_count <= bound);

`ifndef FORMAL
    // The same bound as a concurrent property
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting && !grant[n] && bounded |=> !waiting || other_count + lat_count <= bound);
`endif

    // Admission wait in cycles, per direction. The other direction of the same
    // port may go once in the port's turn. Both fit in one turn only from a
    // quantum of 128 bytes, below that a whole round of the other ports can
    // come twice.
    logic [COUNT_W-1:0] cycle_bound;
    logic [BOUND_W-1:0] cycle_lat;
    logic [BOUND_W-1:0] cycle_total;
    logic [PRODUCT_W-1:0] cycle_lat_budget;

    assign cycle_bound = (cfg.port[n].quantum >= 16'd128) ? drr_bound + 1'b1 : 2 * drr_bound + 1'b1;
    assign cycle_lat_budget = lat_budget + lat_rate * PRODUCT_W'(cycle_bound + 1'b1);

    always_comb begin
      cycle_lat = '0;
      if (|is_lat && bounded) begin
        cycle_lat = BOUND_W'(cycle_lat_budget / (PRODUCT_W'(RATE_ONE_LINE) - lat_rate));
      end
      cycle_total = BOUND_W'(cycle_bound) + cycle_lat;
    end

    for (genvar d = 0; d < 2; d++) begin : g_dir
      logic dir_waiting;
      logic dir_granted;
      logic [COUNT_W-1:0] wait_cycles;
      logic [COUNT_W-1:0] wait_lat;

      assign dir_waiting = (d == 0 ? rd_eligible[n] : wr_eligible[n]) && !is_lat[n] &&
          cfg.port[n].quantum >= 16'(LINE_BYTES) && !safe_mode;
      assign dir_granted = d == 0 ? rq_grant[n] : wq_grant[n];

      always_ff @(posedge clk) begin
        if (!rst_n || !dir_waiting || dir_granted) begin
          wait_cycles <= '0;
          wait_lat    <= '0;
        end else begin
          wait_cycles <= wait_cycles + 1'b1;
          wait_lat    <= wait_lat + COUNT_W'(lat_grant);
        end
      end

      // One-expression form for the formal flow: cycles not taken by the latency port
      f_admit_cycles :
      assert property (@(posedge clk) !rst_n || !dir_waiting || wait_cycles - wait_lat <= cycle_bound);

`ifndef FORMAL
      a_admit_cycles :
      assert property (@(posedge clk) disable iff (!rst_n)
          dir_waiting && !dir_granted && bounded |=> !dir_waiting || wait_cycles <= cycle_total)
      else $error("port %0d waited %0d cycles for admission, bound %0d", n, wait_cycles, cycle_total);
`endif
    end

    // With the latency class off, a port holding no entry of a queue always has
    // room in it, so the wait above starts with the request
    f_room_rd :
    assert property (@(posedge clk) !rst_n || lat_en || safe_mode ||
                     !(rd_valid[n] && rq_room[n] && byte_ok[n] && !rq_holds[n]) || rd_eligible[n]);
    f_room_wr :
    assert property (@(posedge clk) !rst_n || lat_en || safe_mode ||
                     !(wr_valid[n] && wq_room[n] && byte_ok[n] && !wq_holds[n]) || wr_eligible[n]);
  end

endmodule

bind vt_qos_arb vt_qos_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_qos_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .eligible   (eligible),
    .rd_valid   (rd_valid),
    .wr_valid   (wr_valid),
    .rd_eligible(rd_eligible),
    .wr_eligible(wr_eligible),
    .rq_room    (rq_room),
    .wq_room    (wq_room),
    .rq_holds   (rq_holds),
    .wq_holds   (wq_holds),
    .byte_ok    (byte_ok),
    .lat_en     (lat_en),
    .is_lat     (is_lat),
    .grant      (grant),
    .rq_grant   (rq_grant),
    .wq_grant   (wq_grant),
    .lat_grant  (lat_grant),
    .scrub_pick (scrub_pick),
    .scrub_valid(scrub_valid),
    .scrub_room (wq_space_scrub),
    .rq_free     (admit.rq_free),
    .wq_free     (admit.wq_free),
    .rq_free_copy(rq_free),
    .wq_free_copy(wq_free),
    .insert_valid(admit.valid),
    .insert_write(admit.req.write || admit.req.scrub),
    .safe_mode   (safe_mode)
);
