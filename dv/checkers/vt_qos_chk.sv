// Admission checks on one subchannel arbiter, bound into every vt_qos_arb
module vt_qos_chk
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 8,
    parameter  int unsigned NUM_SUBCH  = 2,
    parameter  int unsigned RQ_DEPTH   = 64,
    parameter  int unsigned WQ_DEPTH   = 32,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned DEFICIT_W  = 17
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency, scrub and per-port QoS fields are read.
    input vt_cfg_t                                 cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [ NUM_PORTS-1:0]                eligible,
    input logic    [ NUM_PORTS-1:0]                rd_valid,
    input logic    [ NUM_PORTS-1:0]                wr_valid,
    input logic    [ NUM_PORTS-1:0]                rd_eligible,
    input logic    [ NUM_PORTS-1:0]                wr_eligible,
    input logic    [ NUM_PORTS-1:0]                rq_room,
    input logic    [ NUM_PORTS-1:0]                wq_room,
    input logic    [ NUM_PORTS-1:0]                rq_holds,
    input logic    [ NUM_PORTS-1:0]                wq_holds,
    input logic    [ NUM_PORTS-1:0]                byte_ok,
    input logic                                    lat_en,
    input logic    [ NUM_PORTS-1:0]                is_lat,
    input logic    [ NUM_PORTS-1:0]                grant,
    input logic    [ NUM_PORTS-1:0]                rq_grant,
    input logic    [ NUM_PORTS-1:0]                wq_grant,
    input logic                                    lat_grant,
    input logic                                    scrub_pick,
    input logic                                    scrub_valid,
    input logic                                    scrub_room,
    input logic                                    scrub_overdue,
    input logic                                    scrub_halfway,
    input logic                                    scrub_first,
    input logic    [LONG_CYC_W-1:0]                scrub_age,
    input logic    [PORT_IDX_W-1:0]                current,
    input logic    [ NUM_PORTS-1:0][DEFICIT_W-1:0] deficit,
    input logic    [ NUM_PORTS-1:0][         15:0] quantum,
    input logic    [ NUM_PORTS-1:0]                last_was_read,
    input logic    [ NUM_PORTS-1:0][   RQ_IDX_W:0] rq_count,
    input logic    [ NUM_PORTS-1:0][   WQ_IDX_W:0] wq_count,
    input logic                                    safe_on,
    input logic    [    RQ_IDX_W:0]                rq_free,
    input logic    [    WQ_IDX_W:0]                wq_free,
    input logic    [  RQ_IDX_W+1:0]                rq_free_copy,
    input logic    [  WQ_IDX_W+1:0]                wq_free_copy,
    input logic                                    insert_valid,
    input logic                                    insert_write,
    input logic                                    safe_mode
);

  // Wait counters saturate, and a saturated counter fails f_*_count. Products are wide
  // enough for a full count times the widest constant of the bound. The formal harness
  // keeps every bound below 32 cycles, so there the counters are narrower.
`ifdef FORMAL
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PRODUCT_W = 48;
`else
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned PRODUCT_W = 96;
`endif
  localparam int unsigned TURN_W = 16;
  localparam int unsigned LINE_FP = LINE_BYTES << 8;
  localparam int unsigned OVERDRAFT = (NUM_SUBCH - 1) * LINE_FP;

  // Configuration in force. The arbiter loads its copies one cycle after cfg moves, and
  // the byte buckets fill with cfg in the same cycle, so a level in cycle t was made with
  // the values of cycle t - 1. A write that changes a value the bound depends on starts
  // every wait count again, so waits are counted from the cycle the write is in force.
  logic [NUM_PORTS-1:0][15:0] byte_rate_q;
  logic [NUM_PORTS-1:0][15:0] byte_burst_q;
  logic lat_en_q;
  logic [PORT_W-1:0] lat_port_q;
  logic [LONG_CYC_W-1:0] scrub_interval_q;
  logic [NUM_PORTS-1:0][15:0] quantum_q;
  logic ran_q;
  logic restart;

  // The copies hold the register reset values in the first cycle out of reset
  always_ff @(posedge clk) begin
    ran_q <= rst_n;
    for (int p = 0; p < NUM_PORTS; p++) begin
      byte_rate_q[p]  <= cfg.port[p].byte_rate;
      byte_burst_q[p] <= cfg.port[p].byte_burst;
      quantum_q[p]    <= cfg.port[p].quantum;
    end
    lat_en_q         <= cfg.lat_en;
    lat_port_q       <= cfg.lat_port;
    scrub_interval_q <= cfg.scrub_interval_cyc;
  end

  always_comb begin
    restart = !ran_q || cfg.lat_en != lat_en_q || cfg.lat_port != lat_port_q ||
        cfg.scrub_interval_cyc != scrub_interval_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      restart |= cfg.port[p].byte_rate != byte_rate_q[p] ||
          cfg.port[p].byte_burst != byte_burst_q[p] || cfg.port[p].quantum != quantum_q[p];
    end
  end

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

  // Queue accounting, helpers for the induction. The ports' entries and the free
  // entries fit in the queue. With the latency class off, every port that holds
  // none of a queue has an entry of its own beyond the insert under way. In
  // timing-safe mode, which starts from empty queues, every port has its share.
  localparam int unsigned RQ_SHARE = RQ_DEPTH / NUM_PORTS;
  localparam int unsigned WQ_SHARE = WQ_DEPTH / NUM_PORTS;
  localparam int unsigned TALLY_W = 16;

  logic [TALLY_W-1:0] rq_insert;
  logic [TALLY_W-1:0] wq_insert;
  logic [TALLY_W-1:0] rq_held;
  logic [TALLY_W-1:0] wq_held;
  logic [TALLY_W-1:0] rq_empty;
  logic [TALLY_W-1:0] wq_empty;
  logic [TALLY_W-1:0] rq_unused_share;
  logic [TALLY_W-1:0] wq_unused_share;

  assign rq_insert = TALLY_W'(insert_valid && !insert_write);
  assign wq_insert = TALLY_W'(insert_valid && insert_write);

  always_comb begin
    rq_held = '0;
    wq_held = '0;
    rq_empty = '0;
    wq_empty = '0;
    rq_unused_share = '0;
    wq_unused_share = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rq_held += TALLY_W'(rq_count[p]);
      wq_held += TALLY_W'(wq_count[p]);
      rq_empty += TALLY_W'(rq_count[p] == '0);
      wq_empty += TALLY_W'(wq_count[p] == '0);
      rq_unused_share += TALLY_W'(RQ_SHARE) - TALLY_W'(rq_count[p]);
      wq_unused_share += TALLY_W'(WQ_SHARE) - TALLY_W'(wq_count[p]);
    end
  end

  // The latency-class port may take the reserve, so after LAT_EN clears the reserve is
  // owed until the releases bring it back. From then on it is kept.
  logic rq_reserve_ok;
  logic wq_reserve_ok;
  logic rq_kept;
  logic wq_kept;
  logic rq_kept_q;
  logic wq_kept_q;

  assign rq_reserve_ok = rq_empty + rq_insert <= TALLY_W'(rq_free);
  assign wq_reserve_ok = wq_empty + wq_insert <= TALLY_W'(wq_free);
  assign rq_kept = !lat_en && (rq_kept_q || rq_reserve_ok);
  assign wq_kept = !lat_en && (wq_kept_q || wq_reserve_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_kept_q <= 1'b1;
      wq_kept_q <= 1'b1;
    end else begin
      rq_kept_q <= rq_kept;
      wq_kept_q <= wq_kept;
    end
  end

  f_rq_fill :
  assert property (@(posedge clk) !rst_n || rq_held + TALLY_W'(rq_free) <= TALLY_W'(RQ_DEPTH) + rq_insert);
  f_wq_fill :
  assert property (@(posedge clk) !rst_n || wq_held + TALLY_W'(wq_free) <= TALLY_W'(WQ_DEPTH) + wq_insert);
  f_rq_reserve :
  assert property (@(posedge clk) !rst_n || lat_en || !rq_kept_q || rq_reserve_ok);
  f_wq_reserve :
  assert property (@(posedge clk) !rst_n || lat_en || !wq_kept_q || wq_reserve_ok);
  f_rq_share :
  assert property (@(posedge clk) !rst_n || !safe_on || rq_unused_share + rq_insert <= TALLY_W'(rq_free));
  f_wq_share :
  assert property (@(posedge clk) !rst_n || !safe_on || wq_unused_share + wq_insert <= TALLY_W'(wq_free));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_share
    f_rq_port_share :
    assert property (@(posedge clk) !rst_n || !safe_on || rq_count[p] <= (RQ_IDX_W + 1)'(RQ_SHARE));
    f_wq_port_share :
    assert property (@(posedge clk) !rst_n || !safe_on || wq_count[p] <= (WQ_IDX_W + 1)'(WQ_SHARE));
  end

  // Overdue scrub: set after SCRUB_INTERVAL cycles of waiting, and then admitted in the
  // first cycle with room, whatever the ports ask
  logic [  LONG_CYC_W:0] scrub_waited;
  logic [  LONG_CYC_W:0] scrub_interval;
  logic [  LONG_CYC_W:0] scrub_interval_next;
  logic [LONG_CYC_W-1:0] scrub_limit;

  // Interval in force and the one being loaded, at least one cycle
  assign scrub_interval = scrub_interval_q == '0 ? (LONG_CYC_W + 1)'(1) :
      (LONG_CYC_W + 1)'(scrub_interval_q);
  assign scrub_limit = LONG_CYC_W'(scrub_interval - 1'b1);
  assign scrub_interval_next = cfg.scrub_interval_cyc == '0 ? (LONG_CYC_W + 1)'(1) :
      (LONG_CYC_W + 1)'(cfg.scrub_interval_cyc);

  // Counted up to one past the limit, which is all the check needs. A new interval moves
  // that point, and a scrub that was already overdue stays there.
  always_ff @(posedge clk) begin
    if (!rst_n || !scrub_valid || scrub_pick) begin
      scrub_waited <= '0;
    end else if (scrub_waited > (LONG_CYC_W + 1)'(scrub_limit) ||
                 scrub_waited + 1'b1 >= scrub_interval_next) begin
      scrub_waited <= scrub_interval_next;
    end else begin
      scrub_waited <= scrub_waited + 1'b1;
    end
  end

  f_scrub_overdue :
  assert property (@(posedge clk) !rst_n || !scrub_valid ||
                   scrub_overdue == (scrub_waited > (LONG_CYC_W + 1)'(scrub_limit)));
  f_scrub_first :
  assert property (@(posedge clk) !rst_n || safe_mode || !scrub_valid || !scrub_overdue ||
                   !scrub_room || scrub_pick && scrub_first);

  // The overdue timer stops one past the limit
  f_scrub_age :
  assert property (@(posedge clk) !rst_n ||
                   (scrub_overdue ? (LONG_CYC_W + 1)'(scrub_age) == (LONG_CYC_W + 1)'(scrub_limit) + 1'b1 :
                   scrub_age <= scrub_limit));

`ifndef FORMAL
  a_scrub_overdue :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid && !scrub_pick && !safe_mode && scrub_waited + 1'b1 >= scrub_interval_next
      |=> !scrub_valid || scrub_overdue)
  else $error("scrub waited %0d cycles and is not overdue", scrub_waited + 1'b1);
  a_scrub_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !safe_mode && scrub_valid && scrub_overdue && scrub_room |-> scrub_pick && grant == '0);
`endif

  // Turn length of each port in grants, floor((quantum + 63) / 64), and in cycles. A
  // turn without a line's deficit ends without a grant and still takes its cycle, so a
  // port at quantum 0 costs one cycle per round and a port below a line one cycle,
  // granted or not.
  logic [NUM_PORTS-1:0][TURN_W-1:0] turn;
  logic [NUM_PORTS-1:0][TURN_W-1:0] turn_cycles;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_turn
    assign turn[n] = TURN_W'(({1'b0, quantum[n]} + 17'(LINE_BYTES - 1)) >> 6);
    assign turn_cycles[n] = turn[n] == '0 ? TURN_W'(1) : turn[n];
  end

  // Place of a port in the turn order that starts at the current port
  function automatic int place(int port);
    return port >= int'(current) ? port - int'(current) : port + NUM_PORTS - int'(current);
  endfunction

  // Round-robin state for the induction. A port that is not current keeps less
  // than a line of deficit, and the current one less than its quantum.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_deficit
    f_deficit :
    assert property (@(posedge clk) !rst_n || deficit[p] < DEFICIT_W'(LINE_BYTES) ||
                     PORT_IDX_W'(p) == current && deficit[p] < DEFICIT_W'(quantum[p]));
  end

  // Latency-class bucket: rate and burst with the overdraft of the other subchannels, 8.8
  logic [PRODUCT_W-1:0] lat_rate;
  logic [PRODUCT_W-1:0] lat_budget;

  always_comb begin
    lat_rate   = '0;
    lat_budget = '0;
    for (int m = 0; m < NUM_PORTS; m++) begin
      if (is_lat[m]) begin
        lat_rate   = PRODUCT_W'(byte_rate_q[m]);
        lat_budget = (PRODUCT_W'(byte_burst_q[m]) << 8) + PRODUCT_W'(OVERDRAFT);
      end
    end
  end

  // Scrub interval and the denominator of the closed form, which is positive only when
  // the latency port and overdue scrubs together leave the other ports some cycles
  logic [PRODUCT_W-1:0] interval;
  logic [PRODUCT_W-1:0] line_interval;
  logic [PRODUCT_W-1:0] lat_interval;
  logic bounded;

  assign interval = PRODUCT_W'(scrub_interval);
  assign line_interval = PRODUCT_W'(LINE_FP) * interval;
  assign lat_interval = lat_rate * (interval + 1'b1);
  assign bounded = line_interval > lat_interval;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_wait
    logic [TURN_W-1:0] drr_bound;
    logic [TURN_W-1:0] round_cycles;
    logic [TURN_W-1:0] cycle_bound;
    logic [PRODUCT_W-1:0] wait_num;
    logic [PRODUCT_W-1:0] wait_den;
    logic waiting;
    logic [COUNT_W-1:0] other_count;

    // Grants to the other ports' turns, D_n, and the cycles of those turns, C_n
    always_comb begin
      drr_bound = '0;
      round_cycles = '0;
      for (int m = 0; m < NUM_PORTS; m++) begin
        if (m != n && !is_lat[m]) begin
          drr_bound += turn[m];
          round_cycles += turn_cycles[m];
        end
      end
    end

    // Grants the round-robin can still give before port n's turn and within it:
    // what is left of the current turn, the turns of the ports between the current
    // one and n, and then maybe one grant of n's other direction, after which a
    // port whose deficit is used up waits for the other ports' turns once more.
    logic [TURN_W-1:0] before_turn;
    logic [TURN_W-1:0] before_cycles;
    logic own_turn;
    logic after_other;

    always_comb begin
      before_turn = '0;
      before_cycles = '0;
      own_turn = current == PORT_IDX_W'(n);
      if (own_turn) begin
        if (deficit[n] < DEFICIT_W'(LINE_BYTES)) begin
          before_turn   = drr_bound;
          before_cycles = round_cycles;
          after_other   = deficit[n] + DEFICIT_W'(quantum[n]) >= DEFICIT_W'(2 * LINE_BYTES);
        end else begin
          after_other = deficit[n] >= DEFICIT_W'(2 * LINE_BYTES);
        end
      end else begin
        after_other = deficit[n] + DEFICIT_W'(quantum[n]) >= DEFICIT_W'(2 * LINE_BYTES);
        if (!is_lat[current]) begin
          before_turn   = TURN_W'(deficit[current] >> 6);
          before_cycles = TURN_W'(deficit[current] >> 6);
        end
        for (int m = 0; m < NUM_PORTS; m++) begin
          if (!is_lat[m] && place(m) > 0 && place(m) < place(n)) begin
            before_turn += turn[m];
            before_cycles += turn_cycles[m];
          end
        end
      end
    end

    // Cycles without a latency-class or overdue scrub grant, E_n. The other
    // direction of the same port may go once in the port's turn. Both fit in
    // one turn only from a quantum of 128 bytes, below that a whole round of
    // the other ports can come twice.
    assign cycle_bound = (quantum[n] >= 16'd128) ? round_cycles + 1'b1 : 2 * round_cycles + 1'b1;

    // Closed form W_n <= wait_num / wait_den, kept as a product so that no divider is needed
    assign wait_num = (interval + 1'b1) *
        (PRODUCT_W'(LINE_FP) * PRODUCT_W'(cycle_bound) + lat_budget + lat_rate) + line_interval;
    assign wait_den = line_interval - lat_interval;

    // Grants to other ports since this port's request became eligible. The
    // bounds hold for the round-robin only, not for the fixed admission cycles
    // of timing-safe mode, and for a port whose own quantum covers a line.
    logic line_quantum;

    assign line_quantum = quantum[n] >= 16'(LINE_BYTES);
    assign waiting = eligible[n] && !is_lat[n] && line_quantum && !safe_mode;

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || grant[n] || restart) begin
        other_count <= '0;
      end else if (other_count != '1) begin
        other_count <= other_count + COUNT_W'(|grant && !lat_grant);
      end
    end

    f_other_count :
    assert property (@(posedge clk) !rst_n || other_count != '1);
    f_other_grants :
    assert property (@(posedge clk) !rst_n || !waiting || other_count <= COUNT_W'(drr_bound));
    f_other_turns :
    assert property (@(posedge clk) !rst_n || !waiting ||
                     other_count + COUNT_W'(before_turn) <= COUNT_W'(drr_bound));

    // Admission wait in cycles, per direction
    for (genvar d = 0; d < 2; d++) begin : g_dir
      logic dir_waiting;
      logic dir_granted;
      logic [COUNT_W-1:0] wait_cycles;
      logic [COUNT_W-1:0] wait_lat;
      logic [COUNT_W-1:0] wait_scrub;

      assign dir_waiting = (d == 0 ? rd_eligible[n] : wr_eligible[n]) && !is_lat[n] &&
          line_quantum && !safe_mode;
      assign dir_granted = d == 0 ? rq_grant[n] : wq_grant[n];

      always_ff @(posedge clk) begin
        if (!rst_n || !dir_waiting || dir_granted || restart) begin
          wait_cycles <= '0;
          wait_lat    <= '0;
          wait_scrub  <= '0;
        end else if (wait_cycles != '1) begin
          wait_cycles <= wait_cycles + 1'b1;
          wait_lat    <= wait_lat + COUNT_W'(lat_grant);
          wait_scrub  <= wait_scrub + COUNT_W'(scrub_first);
        end
      end

      // One-expression forms for the formal flow. The first three bound the cycles
      // taken by the round-robin, by the latency-class bucket and by overdue scrubs,
      // which are at least SCRUB_INTERVAL + 1 cycles apart. Their sum is the last.
      f_wait_count :
      assert property (@(posedge clk) !rst_n || wait_cycles != '1);
      f_admit_cycles :
      assert property (@(posedge clk) !rst_n || !dir_waiting ||
                       wait_cycles - wait_lat - wait_scrub <= COUNT_W'(cycle_bound));
      logic other_first;
      logic [TURN_W-1:0] turns_left;

      assign other_first = d == 0 ? last_was_read[n] : !last_was_read[n];
      assign turns_left = before_cycles + (other_first ? (after_other ? TURN_W'(1) : round_cycles + 1'b1) : '0);

      // Helper for the induction: the round-robin cycles still to come fit in E_n
      f_admit_turns :
      assert property (@(posedge clk) !rst_n || !dir_waiting ||
                       wait_cycles - wait_lat - wait_scrub + COUNT_W'(turns_left) <= COUNT_W'(cycle_bound));
      f_admit_lat :
      assert property (@(posedge clk) !rst_n || !dir_waiting ||
                       PRODUCT_W'(wait_lat) * PRODUCT_W'(LINE_FP) <=
                       lat_budget + lat_rate * (PRODUCT_W'(wait_cycles) + 1'b1));
      f_admit_scrub :
      assert property (@(posedge clk) !rst_n || !dir_waiting ||
                       PRODUCT_W'(wait_scrub) * (interval + 1'b1) <= PRODUCT_W'(wait_cycles) + interval);
      // Helper for the induction: the spacing rule has at least the timer's age in hand
      f_admit_scrub_slack :
      assert property (@(posedge clk) !rst_n || !dir_waiting ||
                       PRODUCT_W'(wait_scrub) * (interval + 1'b1) + PRODUCT_W'(scrub_age) <=
                       PRODUCT_W'(wait_cycles) + interval);
      f_admit_wait :
      assert property (@(posedge clk) !rst_n || !dir_waiting || !bounded ||
                       PRODUCT_W'(wait_cycles) * wait_den <= wait_num);

`ifndef FORMAL
      a_admit_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          dir_waiting && !dir_granted && bounded |=> !dir_waiting ||
          PRODUCT_W'(wait_cycles) * wait_den <= wait_num)
      else
        $error(
            "port %0d waited %0d cycles for admission, bound %0d",
            n,
            wait_cycles,
            wait_num / wait_den
        );
`endif
    end

    // With the latency class off and the reserve in place, a port holding no entry of a
    // queue always has room in it, so the wait above starts with the request
    f_room_rd :
    assert property (@(posedge clk) !rst_n || !rq_kept || safe_mode ||
                     !(rd_valid[n] && rq_room[n] && byte_ok[n] && !rq_holds[n]) || rd_eligible[n]);
    f_room_wr :
    assert property (@(posedge clk) !rst_n || !wq_kept || safe_mode ||
                     !(wr_valid[n] && wq_room[n] && byte_ok[n] && !wq_holds[n]) || wr_eligible[n]);

    // From half the scrub's interval on, a holder of the write queue leaves its room
    f_wq_scrub_room :
    assert property (@(posedge clk) !rst_n || safe_mode || !wq_grant[n] || !wq_holds[n] ||
                     !scrub_halfway || int'(wq_free) > int'(insert_valid && insert_write) + NUM_PORTS);
  end

endmodule

bind vt_qos_arb vt_qos_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_SUBCH(NUM_SUBCH),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH)
) u_qos_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .eligible     (eligible),
    .rd_valid     (rd_valid),
    .wr_valid     (wr_valid),
    .rd_eligible  (rd_eligible),
    .wr_eligible  (wr_eligible),
    .rq_room      (rq_room),
    .wq_room      (wq_room),
    .rq_holds     (rq_holds),
    .wq_holds     (wq_holds),
    .byte_ok      (byte_ok),
    .lat_en       (lat_en),
    .is_lat       (is_lat),
    .grant        (grant),
    .rq_grant     (rq_grant),
    .wq_grant     (wq_grant),
    .lat_grant    (lat_grant),
    .scrub_pick   (scrub_pick),
    .scrub_valid  (scrub_valid),
    .scrub_room   (wq_space_scrub),
    .scrub_overdue(scrub_overdue),
    .scrub_halfway(scrub_halfway),
    .scrub_first  (scrub_first),
    .scrub_age    (scrub_age),
    .current      (current),
    .deficit      (deficit),
    .quantum      (quantum),
    .last_was_read(last_was_read),
    .rq_count     (rq_count),
    .wq_count     (wq_count),
    .safe_on      (safe_state == SAFE_ON),
    .rq_free      (admit.rq_free),
    .wq_free      (admit.wq_free),
    .rq_free_copy (rq_free),
    .wq_free_copy (wq_free),
    .insert_valid (admit.valid),
    .insert_write (admit.req.write || admit.req.scrub),
    .safe_mode    (safe_mode)
);
