// Scheduler stage 2: per-class oldest-first picks for the row and column slots.
// The stage 1 vectors already allow for every command except this stage's own
// previous pick, so each entry is first corrected against that pick (same or
// other rank and bank group, same bank). Every class is picked in parallel, the
// highest class with a candidate is chosen, and only the winner's index and bank
// fields move on.
module vt_sched_pick
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH = 64,
    parameter int unsigned WQ_DEPTH = 32,
    localparam int unsigned BI_W = $clog2(NUM_RANKS * BANKS_PER_RANK)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the rank-switch count is used here
    input  vt_pkg::vt_cfg_t                               cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  vt_bus_mode_e                                  mode,
    input  logic            [ RQ_DEPTH-1:0]               rq_col,
    input  logic            [ RQ_DEPTH-1:0]               rq_act,
    input  logic            [ RQ_DEPTH-1:0]               rq_pre,
    input  logic            [ RQ_DEPTH-1:0]               rq_lat,
    input  logic            [ RQ_DEPTH-1:0]               rq_aged,
    input  logic            [ RQ_DEPTH-1:0][    BI_W-1:0] rq_bank,
    input  logic            [ RQ_DEPTH-1:0][RQ_DEPTH-1:0] rq_older,
    input  logic            [ WQ_DEPTH-1:0]               wq_col,
    input  logic            [ WQ_DEPTH-1:0]               wq_act,
    input  logic            [ WQ_DEPTH-1:0]               wq_pre,
    input  logic            [ WQ_DEPTH-1:0]               wq_write,
    input  logic            [ WQ_DEPTH-1:0]               wq_promote,
    input  logic            [ WQ_DEPTH-1:0]               wq_aged,
    input  logic            [ WQ_DEPTH-1:0][    BI_W-1:0] wq_bank,
    input  logic            [ WQ_DEPTH-1:0][WQ_DEPTH-1:0] wq_older,
    input  logic            [NUM_RANKS-1:0]               faw_ok0,
    input  logic            [NUM_RANKS-1:0]               faw_ok1,
    input  logic            [  COL_REL-1:0]               col_ok8,
    input  logic            [          1:0]               act_ok8,
    input  vt_row_pick_t                                  maint_row,
    input  vt_col_pick_t                                  maint_col,
    input  vt_row_pick_t                                  idle_row,
    input  logic                                          credit_return,
    input  logic                                          credit_cancel,
    output vt_row_pick_t                                  row_pick,
    output vt_col_pick_t                                  col_pick,
    // This cycle's pick is a write, for the drain count
    output logic                                          col_write
);

  localparam int unsigned CREDIT_W = $clog2(RDQ_DEPTH + 1);

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   bank;
  } vt_bank_addr_t;

  function automatic vt_bank_addr_t split(logic [BI_W-1:0] b);
    vt_bank_addr_t a;
    a.bank = b[BA_W-1:0];
    a.bg   = b[BA_W+:BG_W];
    a.rank = (NUM_RANKS > 1) ? RANK_W'(b >> BANK_W) : '0;
    return a;
  endfunction

  function automatic logic [IDX_W-1:0] encode(logic [MAX_RQ-1:0] onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < MAX_RQ; i++) if (onehot[i]) idx = idx | IDX_W'(i);
    return idx;
  endfunction

  function automatic logic [BI_W-1:0] select_bank(logic [MAX_RQ-1:0] onehot,
                                                  logic [MAX_RQ-1:0][BI_W-1:0] banks);
    logic [BI_W-1:0] b;
    b = '0;
    for (int unsigned i = 0; i < MAX_RQ; i++) if (onehot[i]) b = b | banks[i];
    return b;
  endfunction

  // Previous pick
  vt_row_pick_t row_q;
  vt_col_pick_t col_q;
  logic [CREDIT_W-1:0] credits_q;
  logic [RANK_W-1:0] last_rank_q;
  logic [4:0] run_q;
  logic [4:0] rank_switch_q;
  logic [RANK_W-1:0] pref_rank;

  assign row_pick  = row_q;
  assign col_pick  = col_q;
  assign pref_rank = (NUM_RANKS > 1 && run_q >= rank_switch_q) ? ~last_rank_q : last_rank_q;

  // Correction against the previous pick
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic row_conflict(vt_row_pick_t prev, vt_bank_addr_t a);
    logic conflict;
    conflict = prev.rank == a.rank;
    if (row_is_bank_cmd(prev.cmd)) conflict = conflict && prev.bg == a.bg && prev.bank == a.bank;
    return prev.valid && conflict;
  endfunction

  function automatic logic col_follow(vt_col_pick_t prev, logic write, vt_bank_addr_t a,
                                      logic [COL_REL-1:0] ok);
    return !prev.valid || ok[{prev.cmd==COL_WR, write, prev.rank==a.rank, prev.bg==a.bg}];
  endfunction

  function automatic logic act_follow(vt_row_pick_t prev, vt_bank_addr_t a, logic [1:0] ok,
                                      logic [NUM_RANKS-1:0] f0, logic [NUM_RANKS-1:0] f1);
    logic follow;
    follow = ok[prev.bg==a.bg] && f1[a.rank];
    if (!prev.valid || prev.cmd != ROW_ACT || prev.rank != a.rank) follow = f0[a.rank];
    return follow;
  endfunction

  function automatic logic col_same_bank(vt_col_pick_t prev, vt_bank_addr_t a);
    return prev.valid && prev.cmd != COL_MRR && prev.rank == a.rank && prev.bg == a.bg && prev.bank == a.bank;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A read's credit leaves the count while its pick is in the pick register,
  // so the count never waits on this cycle's pick; a pick sees the credits
  // left after the one in flight
  logic credit_take;
  logic credit_ok;
  assign credit_take = col_q.valid && col_q.cmd != COL_WR;
  assign credit_ok   = credits_q > CREDIT_W'(credit_take);

  logic [MAX_RQ-1:0] rq_c, rq_r, rq_act_ok, rq_c_raw, rq_r_raw;
  logic [MAX_RQ-1:0] wq_c, wq_r, wq_act_ok, wq_c_raw, wq_r_raw;
  logic [MAX_RQ-1:0] rq_pref, wq_pref;
  logic [MAX_RQ-1:0][BI_W-1:0] rq_bank_x, wq_bank_x;
  logic [MAX_RQ-1:0][MAX_RQ-1:0] rq_older_x, wq_older_x;

  always_comb begin
    rq_c = '0;
    rq_r = '0;
    rq_c_raw = '0;
    rq_r_raw = '0;
    wq_c_raw = '0;
    wq_r_raw = '0;
    rq_act_ok = '0;
    rq_pref = '0;
    wq_c = '0;
    wq_r = '0;
    wq_act_ok = '0;
    wq_pref = '0;
    rq_bank_x = '0;
    wq_bank_x = '0;
    rq_older_x = '0;
    wq_older_x = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic vt_bank_addr_t a = split(rq_bank[i]);
      automatic
      logic
      pend = col_q.valid && col_q.src == SRC_QUEUE && !col_q.from_wq && col_q.idx == IDX_W'(i);
      automatic logic busy = row_conflict(row_q, a);
      rq_bank_x[i] = rq_bank[i];
      rq_older_x[i] = MAX_RQ'(rq_older[i]);
      rq_c_raw[i] = rq_col[i] && !pend && !busy && credit_ok;
      rq_r_raw[i] = (rq_act[i] || rq_pre[i]) && !busy;
      rq_c[i] = rq_c_raw[i] && col_follow(col_q, 1'b0, a, col_ok8);
      rq_act_ok[i] = rq_act[i] && !busy && act_follow(row_q, a, act_ok8, faw_ok0, faw_ok1);
      rq_r[i] = rq_act_ok[i] || (rq_pre[i] && !busy && !col_same_bank(col_q, a));
      rq_pref[i] = a.rank == pref_rank;
    end
    for (int unsigned j = 0; j < WQ_DEPTH; j++) begin
      automatic vt_bank_addr_t a = split(wq_bank[j]);
      automatic
      logic
      pend = col_q.valid && col_q.src == SRC_QUEUE && col_q.from_wq && col_q.idx == IDX_W'(j);
      automatic logic busy = row_conflict(row_q, a);
      wq_bank_x[j] = wq_bank[j];
      wq_older_x[j] = MAX_RQ'(wq_older[j]);
      wq_c_raw[j] = wq_col[j] && !pend && !busy && (wq_write[j] ? mode == MODE_DRAIN : credit_ok);
      wq_r_raw[j] = (wq_act[j] || wq_pre[j]) && !busy;
      wq_c[j] = wq_c_raw[j] && col_follow(col_q, wq_write[j], a, col_ok8);
      wq_act_ok[j] = wq_act[j] && !busy && act_follow(row_q, a, act_ok8, faw_ok0, faw_ok1);
      wq_r[j] = wq_act_ok[j] || (wq_pre[j] && !busy && !col_same_bank(col_q, a));
      wq_pref[j] = a.rank == pref_rank;
    end
  end

  // Per-class oldest picks
  logic [MAX_RQ-1:0] rq_lat_x, rq_aged_x, wq_prom_x, wq_aged_x;
  assign rq_lat_x  = MAX_RQ'(rq_lat);
  assign rq_aged_x = MAX_RQ'(rq_aged);
  assign wq_prom_x = MAX_RQ'(wq_promote);
  assign wq_aged_x = MAX_RQ'(wq_aged);

  logic [MAX_RQ-1:0] c_rq_lat, c_rq_aged, c_rq_pref, c_rq_any;
  logic [MAX_RQ-1:0] c_wq_prom, c_wq_aged, c_wq_pref, c_wq_any;
  logic [MAX_RQ-1:0] r_rq_lat, r_rq_aged, r_rq_any;
  logic [MAX_RQ-1:0] r_wq_prom, r_wq_aged, r_wq_any;

  assign c_rq_lat  = oldest(rq_c & rq_lat_x, rq_older_x, RQ_DEPTH);
  assign c_rq_aged = oldest(rq_c & rq_aged_x, rq_older_x, RQ_DEPTH);
  assign c_rq_pref = oldest(rq_c & rq_pref, rq_older_x, RQ_DEPTH);
  assign c_rq_any  = oldest(rq_c, rq_older_x, RQ_DEPTH);
  assign c_wq_prom = oldest(wq_c & wq_prom_x, wq_older_x, WQ_DEPTH);
  assign c_wq_aged = oldest(wq_c & wq_aged_x, wq_older_x, WQ_DEPTH);
  assign c_wq_pref = oldest(wq_c & wq_pref, wq_older_x, WQ_DEPTH);
  assign c_wq_any  = oldest(wq_c, wq_older_x, WQ_DEPTH);
  assign r_rq_lat  = oldest(rq_r & rq_lat_x, rq_older_x, RQ_DEPTH);
  assign r_rq_aged = oldest(rq_r & rq_aged_x, rq_older_x, RQ_DEPTH);
  assign r_rq_any  = oldest(rq_r, rq_older_x, RQ_DEPTH);
  assign r_wq_prom = oldest(wq_r & wq_prom_x, wq_older_x, WQ_DEPTH);
  assign r_wq_aged = oldest(wq_r & wq_aged_x, wq_older_x, WQ_DEPTH);
  assign r_wq_any  = oldest(wq_r, wq_older_x, WQ_DEPTH);

  // Class priority. A class is chosen by its candidates before the correction
  // for the previous pick, and its oldest corrected candidate wins. When only
  // the correction holds the class back the slot stays empty for a cycle, so
  // that a stream in a lower class cannot starve it.
  logic [MAX_RQ-1:0] rq_lat_raw_c, rq_aged_raw_c, rq_pref_raw_c;
  logic [MAX_RQ-1:0] wq_prom_raw_c, wq_aged_raw_c, wq_pref_raw_c;
  logic [MAX_RQ-1:0] col_win;
  logic col_wq;
  logic [MAX_RQ-1:0] row_win;
  logic row_wq;

  assign rq_lat_raw_c  = rq_c_raw & rq_lat_x;
  assign rq_aged_raw_c = rq_c_raw & rq_aged_x;
  assign rq_pref_raw_c = rq_c_raw & rq_pref;
  assign wq_prom_raw_c = wq_c_raw & wq_prom_x;
  assign wq_aged_raw_c = wq_c_raw & wq_aged_x;
  assign wq_pref_raw_c = wq_c_raw & wq_pref;

  always_comb begin
    col_win = '0;
    col_wq  = 1'b0;
    if (|rq_lat_raw_c) begin
      col_win = c_rq_lat;
    end else if (mode == MODE_DRAIN && |wq_c_raw) begin
      col_wq = 1'b1;
      if (|wq_prom_raw_c) col_win = c_wq_prom;
      else if (|wq_aged_raw_c) col_win = c_wq_aged;
      else if (|wq_pref_raw_c) col_win = c_wq_pref;
      else col_win = c_wq_any;
    end else if (|rq_c_raw) begin
      if (|rq_aged_raw_c) col_win = c_rq_aged;
      else if (|rq_pref_raw_c) col_win = c_rq_pref;
      else col_win = c_rq_any;
    end else begin
      col_wq = 1'b1;
      if (|wq_prom_raw_c) col_win = c_wq_prom;
      else if (|wq_aged_raw_c) col_win = c_wq_aged;
      else if (|wq_pref_raw_c) col_win = c_wq_pref;
      else col_win = c_wq_any;
    end

    row_win = '0;
    row_wq  = 1'b0;
    if (|(rq_r_raw & rq_lat_x)) begin
      row_win = r_rq_lat;
    end else if (|(wq_r_raw & wq_prom_x)) begin
      row_win = r_wq_prom;
      row_wq  = 1'b1;
    end else if (mode == MODE_DRAIN) begin
      if (|(wq_r_raw & wq_aged_x)) begin
        row_win = r_wq_aged;
        row_wq  = 1'b1;
      end else if (|(rq_r_raw & rq_aged_x)) begin
        row_win = r_rq_aged;
      end else if (|wq_r_raw) begin
        row_win = r_wq_any;
        row_wq  = 1'b1;
      end else begin
        row_win = r_rq_any;
      end
    end else begin
      if (|(rq_r_raw & rq_aged_x)) begin
        row_win = r_rq_aged;
      end else if (|(wq_r_raw & wq_aged_x)) begin
        row_win = r_wq_aged;
        row_wq  = 1'b1;
      end else if (|rq_r_raw) begin
        row_win = r_rq_any;
      end else begin
        row_win = r_wq_any;
        row_wq  = 1'b1;
      end
    end
  end

  // Next picks
  vt_row_pick_t row_d;
  vt_col_pick_t col_d;

  always_comb begin
    automatic vt_bank_addr_t a;
    automatic logic [BI_W-1:0] b;

    col_d = '0;
    if (maint_col.valid && !(col_q.valid && col_q.src == SRC_MAINT) && credit_ok) begin
      col_d = maint_col;
    end else if (|col_win) begin
      b = select_bank(col_win, col_wq ? wq_bank_x : rq_bank_x);
      a = split(b);
      col_d.valid = 1'b1;
      col_d.src = SRC_QUEUE;
      col_d.from_wq = col_wq;
      col_d.idx = encode(col_win);
      col_d.rmw = col_wq && !(|(col_win & MAX_RQ'(wq_write)));
      col_d.cmd = (col_wq && !col_d.rmw) ? COL_WR : COL_RD;
      col_d.rank = a.rank;
      col_d.bg = a.bg;
      col_d.bank = a.bank;
    end

    row_d = '0;
    if (maint_row.valid && !(row_q.valid && row_q.rank == maint_row.rank)
        && !(row_q.valid && row_q.src == SRC_MAINT)) begin
      row_d = maint_row;
    end else if (|row_win) begin
      b = select_bank(row_win, row_wq ? wq_bank_x : rq_bank_x);
      a = split(b);
      row_d.valid = 1'b1;
      row_d.src = SRC_QUEUE;
      row_d.from_wq = row_wq;
      row_d.idx = encode(row_win);
      row_d.cmd = (|(row_win & (row_wq ? wq_act_ok : rq_act_ok))) ? ROW_ACT : ROW_PRE;
      row_d.rank = a.rank;
      row_d.bg = a.bg;
      row_d.bank = a.bank;
    end else if (idle_row.valid && !row_conflict(
            row_q, '{rank: idle_row.rank, bg: idle_row.bg, bank: idle_row.bank}
        ) && !col_same_bank(
            col_q, '{rank: idle_row.rank, bg: idle_row.bg, bank: idle_row.bank}
        )) begin
      row_d = idle_row;
    end
  end

  assign col_write = col_d.valid && col_d.cmd == COL_WR;

  // Pick registers, RDQ credits and the rank run

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q <= '0;
      col_q <= '0;
      credits_q <= CREDIT_W'(RDQ_DEPTH);
      last_rank_q <= '0;
      run_q <= '0;
      rank_switch_q <= RANK_SWITCH_RESET;
    end else begin
      rank_switch_q <= cfg.rank_switch;
      row_q <= row_d;
      col_q <= col_d;
      credits_q <= credits_q - CREDIT_W'(credit_take) + CREDIT_W'(credit_cancel) + CREDIT_W'(credit_return);
      if (col_d.valid && col_d.src == SRC_QUEUE) begin
        if (col_d.rank == last_rank_q) begin
          if (run_q != '1) run_q <= run_q + 5'd1;
        end else begin
          last_rank_q <= col_d.rank;
          run_q <= 5'd1;
        end
      end
    end
  end

endmodule
