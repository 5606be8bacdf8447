// Scheduler slot rules: ACT gate, device bank state, credits, single issue, bank owners and drain length
module vt_sched_chk
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input vt_row_slot_t                                row_cmd,
    input vt_col_slot_t                                col_cmd,
    input vt_row_pick_t                                slot_row,
    input vt_col_pick_t                                slot_col,
    input logic         [               NUM_RANKS-1:0] block_any,
    input logic         [NUM_RANKS*BANKS_PER_RANK-1:0] bank_open,
    input logic         [               NUM_RANKS-1:0] rank_closed,
    input logic         [     $clog2(RDQ_DEPTH+1)-1:0] credits,
    input logic                                        pair_ok,
    input logic         [        $clog2(MAX_WQ+1)-1:0] wq_total,
    input logic         [                         1:0] wq_flight,
    // Drain from HIGH
    input logic                                                       drain_high,
    input logic                                                       pick_write,
    input logic          [                         5:0]               wm_high,
    input logic          [                         5:0]               wm_low,
    // Read queue and ACT tokens, for the bank owners
    input logic          [RQ_DEPTH-1:0]                rq_valid,
    input logic          [RQ_DEPTH-1:0]                rq_row_hit,
    input logic          [RQ_DEPTH-1:0]                rq_aged,
    input logic          [RQ_DEPTH-1:0]                rq_lat,
    input logic          [RQ_DEPTH-1:0]                rq_promote,
    input vt_line_addr_t [RQ_DEPTH-1:0]                rq_addr,
    input logic          [RQ_DEPTH-1:0][PORT_W-1:0]    rq_port,
    input logic          [RQ_DEPTH-1:0][RQ_DEPTH-1:0]  rq_older,
    input logic          [NUM_PORTS-1:0]               act_hold,
    // The slot column comes from the timing-safe slot engine
    input logic                                        fixed_col,
    // Latency-class reservations
    input logic          [RQ_DEPTH-1:0]                resv_holder,
    input logic          [NUM_RANKS*BANKS_PER_RANK-1:0] reserved,
    input vt_line_addr_t [WQ_DEPTH-1:0]                wq_addr,
    input logic          [NUM_RANKS-1:0]               rank_timer,
    input logic                                        safe_on,
    input logic          [NUM_RANKS-1:0]               col_drive
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BI_W = $clog2(BANKS);
  localparam int unsigned BANK_IDX = 1 << BA_W;

  logic [BI_W-1:0] row_bank;
  logic [BI_W-1:0] col_bank;
  logic refsb_open;

  assign row_bank = BI_W'({row_cmd.rank, row_cmd.bg, row_cmd.bank});
  assign col_bank = BI_W'({col_cmd.rank, col_cmd.bg, col_cmd.bank});

  always_comb begin
    refsb_open = 1'b0;
    for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (b / BANKS_PER_RANK == 32'(row_cmd.rank) && (b / BANK_IDX) % BANK_GROUPS == g
            && b % BANK_IDX == 32'(row_cmd.bank) && bank_open[b]) begin
          refsb_open = 1'b1;
        end
      end
    end
  end

  logic [NUM_RANKS-1:0] block_prev;

  always_ff @(posedge clk) block_prev <= rst_n ? block_any : '0;

  // No ACT to a rank an owner blocked in the previous cycle
  a_act_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_cmd.valid && row_cmd.cmd == ROW_ACT |-> !block_prev[row_cmd.rank]);

  // ACT to a closed bank, RD and WR to an open one
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_cmd.valid && row_cmd.cmd == ROW_ACT |-> !bank_open[row_bank]);

  a_col_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_cmd.valid && col_cmd.cmd != COL_MRR |-> bank_open[col_bank]);

  // Rank-wide commands on a closed rank
  a_rank_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_cmd.valid && row_cmd.cmd inside {ROW_REFAB, ROW_RFMAB, ROW_SRE, ROW_MRW}
                   |-> rank_closed[row_cmd.rank]);

  a_refsb_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_cmd.valid && row_cmd.cmd == ROW_REFSB |-> !refsb_open);

  // RDQ credits stay in range
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= ($clog2(
      RDQ_DEPTH + 1
  ))'(RDQ_DEPTH));

  // A queue entry's column command goes once
  a_single_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot_col.valid && slot_col.src == SRC_QUEUE && $past(
      slot_col.valid && slot_col.src == SRC_QUEUE
  ) |-> !(slot_col.from_wq == $past(
      slot_col.from_wq
  ) && slot_col.idx == $past(
      slot_col.idx
  ) && slot_col.rmw == $past(
      slot_col.rmw
  )));

  // Slot fields agree with the issue record
  a_slot_match :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_cmd.valid == slot_row.valid && col_cmd.valid == slot_col.valid);

  // Every pair entering the slots passes the same-cycle rules
  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pair_ok);

  // Bank owners. A read is behind an owner when an older aged read of its
  // bank misses and that read's port had an ACT token in the previous cycle.
  // Such a read, unless it is latency-class or promoted, gets no column
  // command. The pick pipeline is four cycles deep from the queue state to
  // the slot, so the rule is checked on reads that were behind an owner and
  // ordinary through three cycles around that point.
  localparam int unsigned HOLD_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);

  logic [NUM_PORTS-1:0] hold_prev;
  logic [RQ_DEPTH-1:0] behind;
  logic [RQ_DEPTH-1:0] ordinary;
  logic [RQ_DEPTH-1:0] behind_p1, behind_p2, behind_p3, behind_p4, behind_p5;
  logic [RQ_DEPTH-1:0] ordinary_p1, ordinary_p2, ordinary_p3, ordinary_p4, ordinary_p5;

  always_ff @(posedge clk) hold_prev <= rst_n ? act_hold : '1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BI_W-1:0] bank_of(vt_line_addr_t a);
    return BI_W'({a.rank, a.bg, a.bank});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      behind[i] = 1'b0;
      ordinary[i] = !rq_lat[i] && !rq_promote[i];
      for (int unsigned j = 0; j < RQ_DEPTH; j++) begin
        if (j != i && rq_valid[j] && rq_aged[j] && !rq_row_hit[j] && rq_older[j][i]
            && bank_of(rq_addr[j]) == bank_of(rq_addr[i])
            && !(32'(rq_port[j]) < NUM_PORTS && hold_prev[HOLD_W'(rq_port[j])])) begin
          behind[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_p1 <= '0;
      behind_p2 <= '0;
      behind_p3 <= '0;
      behind_p4 <= '0;
      behind_p5 <= '0;
      ordinary_p1 <= '0;
      ordinary_p2 <= '0;
      ordinary_p3 <= '0;
      ordinary_p4 <= '0;
      ordinary_p5 <= '0;
    end else begin
      behind_p1 <= behind;
      behind_p2 <= behind_p1;
      behind_p3 <= behind_p2;
      behind_p4 <= behind_p3;
      behind_p5 <= behind_p4;
      ordinary_p1 <= ordinary;
      ordinary_p2 <= ordinary_p1;
      ordinary_p3 <= ordinary_p2;
      ordinary_p4 <= ordinary_p3;
      ordinary_p5 <= ordinary_p4;
    end
  end

  logic read_col;
  logic [RQ_W-1:0] read_idx;

  assign read_col = slot_col.valid && slot_col.src == SRC_QUEUE && !slot_col.from_wq && slot_col.cmd == COL_RD
      && !fixed_col;
  assign read_idx = RQ_W'(slot_col.idx);

  a_owner_col :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_col |-> !(behind_p3[read_idx] && behind_p4[read_idx] && behind_p5[read_idx]
                                  && ordinary_p3[read_idx] && ordinary_p4[read_idx] && ordinary_p5[read_idx]));

  // The registered write count still holds every write past stage 2. The
  // drain exit saturates at zero, so a wrong correction would go unseen there.
  a_wq_flight_counted :
  assert property (@(posedge clk) disable iff (!rst_n) wq_total >= $bits(wq_total)'(wq_flight));

  // Drain from HIGH. A write picked in cycle p of the HIGH phase is on the
  // slot in p + 2 unless stage 3 drops it. The phase issues at most
  // HIGH - LOW writes. When it ends with more than LOW counted writes left
  // (so on its count), it issues exactly HIGH - LOW less the picks of its
  // last two cycles that were dropped, which come too late to be picked again.
  localparam int unsigned COUNT_W = $clog2(MAX_WQ + 1);

  logic [COUNT_W-1:0] high_budget;
  logic [COUNT_W-1:0] budget_prev;
  logic [COUNT_W-1:0] high_budget_q;
  logic [COUNT_W-1:0] high_left;
  logic high_p1, high_p2;
  logic high_pick_p1, high_pick_p2;
  logic high_issue;
  logic high_drop;
  logic [COUNT_W-1:0] high_issued;
  logic on_count, on_count_p1, on_count_p2;
  logic drop_p1;

  assign high_budget = (wm_high > wm_low) ? COUNT_W'(wm_high - wm_low) : '0;
  assign high_left = (wq_total > COUNT_W'(wq_flight)) ? wq_total - COUNT_W'(wq_flight) : '0;
  assign high_issue = high_pick_p2 && slot_col.valid && slot_col.cmd == COL_WR;
  assign high_drop = high_pick_p2 && !high_issue;
  assign on_count = (COUNT_W + 1)'(high_left) > (COUNT_W + 1)'(wm_low) + (COUNT_W + 1)'(pick_write);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_prev <= '0;
      high_budget_q <= '0;
      high_p1 <= 1'b0;
      high_p2 <= 1'b0;
      high_pick_p1 <= 1'b0;
      high_pick_p2 <= 1'b0;
      high_issued <= '0;
      on_count_p1 <= 1'b0;
      on_count_p2 <= 1'b0;
      drop_p1 <= 1'b0;
    end else begin
      // The phase keeps the budget of the cycle that started it
      budget_prev <= high_budget;
      if (drain_high && !high_p1) high_budget_q <= budget_prev;
      high_p1 <= drain_high;
      high_p2 <= high_p1;
      high_pick_p1 <= drain_high && pick_write;
      high_pick_p2 <= high_pick_p1;
      on_count_p1 <= drain_high && on_count;
      on_count_p2 <= on_count_p1;
      drop_p1 <= high_drop;
      if (high_p1 && !high_p2) high_issued <= COUNT_W'(high_issue);
      else if (high_issue) high_issued <= high_issued + 1'b1;
    end
  end

  a_drain_high_most :
  assert property (@(posedge clk) disable iff (!rst_n) high_p2 |-> high_issued <= high_budget_q);

  a_drain_high_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   high_p2 && !high_p1 && on_count_p2
                   |-> (COUNT_W + 2)'(high_issued) + (COUNT_W + 2)'(high_issue) + (COUNT_W + 2)'(high_drop)
                       + (COUNT_W + 2)'(drop_p1) == (COUNT_W + 2)'(high_budget_q));

  // Latency-class reservations. A bank has at most one holder, and while it
  // keeps that holder a command of the holder's chain issues within
  // RESV_BOUND counted cycles: the holder's own PRE or ACT, or a column
  // command of an entry of the holder's line. Cycles in which a maintenance
  // owner blocks the holder's rank, a rank-wide timer runs there (tRFC,
  // tRFCsb, tRFM), no RDQ credit is free or the timing-safe engine runs are
  // not counted. The bound and its terms are in the specification.
  localparam int unsigned RESV_BOUND = 64;
  localparam int unsigned RESV_W = 12;
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);

  logic [BANKS-1:0][RQ_W-1:0] resv_idx;
  logic [BANKS-1:0][RQ_W-1:0] resv_idx_prev;
  logic [BANKS-1:0][1:0] resv_count;
  logic [BANKS-1:0] resv_chain_cmd;
  logic [BANKS-1:0][RESV_W-1:0] resv_wait;
  logic [BANKS-1:0] resv_late;
  logic [BANKS-1:0] resv_mismatch;
  vt_line_addr_t col_line;

  assign col_line = slot_col.from_wq ? wq_addr[WQ_W'(slot_col.idx)] : rq_addr[RQ_W'(slot_col.idx)];

  always_comb begin
    resv_idx   = '0;
    resv_count = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      if (resv_holder[i]) begin
        resv_idx[bank_of(rq_addr[i])] = RQ_W'(i);
        resv_count[bank_of(rq_addr[i])] += 2'd1;
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      resv_mismatch[b] = resv_count[b] != 2'(reserved[b]);
      resv_chain_cmd[b] = 1'b0;
      if (slot_row.valid && slot_row.src == SRC_QUEUE && !slot_row.from_wq && row_bank == BI_W'(b)
          && RQ_W'(slot_row.idx) == resv_idx[b]) begin
        resv_chain_cmd[b] = 1'b1;
      end
      if (slot_col.valid && slot_col.src == SRC_QUEUE && col_bank == BI_W'(b)
          && col_line == rq_addr[resv_idx[b]]) begin
        resv_chain_cmd[b] = 1'b1;
      end
      resv_late[b] = resv_wait[b] > RESV_W'(RESV_BOUND);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (!rst_n || !reserved[b] || resv_idx[b] != resv_idx_prev[b] || resv_chain_cmd[b]) begin
        resv_wait[b] <= '0;
      end else if (!(block_any[b/BANKS_PER_RANK] || rank_timer[b/BANKS_PER_RANK] || credits == '0 || safe_on)
                   && resv_wait[b] != '1) begin
        resv_wait[b] <= resv_wait[b] + 1'b1;
      end
      resv_idx_prev[b] <= rst_n ? resv_idx[b] : '0;
    end
  end

  a_resv_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) resv_mismatch == '0);

  // No column after its rank's alert drain window
  logic [NUM_RANKS-1:0] col_drive_prev;

  always_ff @(posedge clk) col_drive_prev <= rst_n ? col_drive : '1;

  a_col_window :
  assert property (@(posedge clk) disable iff (!rst_n) col_cmd.valid |-> col_drive_prev[col_cmd.rank]);

  a_resv_progress :
  assert property (@(posedge clk) disable iff (!rst_n) resv_late == '0);

endmodule

bind vt_sched vt_sched_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_RANKS(NUM_RANKS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH)
) u_vt_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_cmd(row_cmd),
    .col_cmd(col_cmd),
    .slot_row(slot_row),
    .slot_col(slot_col),
    .block_any(block_any),
    .bank_open(bank_open),
    .rank_closed(rank_closed),
    .credits(u_pick.credits_q),
    .pair_ok(tc.pair_ok),
    .wq_total(u_drain.wq_total),
    .wq_flight(u_drain.wq_flight),
    .drain_high(u_drain.drain_high_q),
    .pick_write(pick_write),
    .wm_high(cfg.wm_high),
    .wm_low(cfg.wm_low),
    .rq_valid(q.rq_valid),
    .rq_row_hit(q.rq_row_hit),
    .rq_aged(q.rq_aged),
    .rq_lat(q.rq_lat),
    .rq_promote(q.rq_promote),
    .rq_addr(q.rq_addr),
    .rq_port(q.rq_port),
    .rq_older(q.rq_older),
    .act_hold(act.act_hold),
    .fixed_col(fixed_col_q),
    .resv_holder(holder_q),
    .reserved(reserved_q),
    .wq_addr(q.wq_addr),
    .rank_timer(tc.rank_timer),
    .safe_on(safe_on),
    .col_drive(maint.abo_col_drive)
);
