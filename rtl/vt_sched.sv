// Per-subchannel scheduler: one row and one column command per cycle.
// Stage 1 (this module) registers every entry's eligibility for the command slot
// two cycles ahead, allowing for the command stage 3 is issuing now; stage 2
// (vt_sched_pick) corrects it for its own previous pick and picks per class with
// the age matrices; stage 3 (vt_sched_issue) checks the winners against vt_tcheck
// at tCK resolution, sets phases and registers the slots, dropping a winner that
// would break a rule. vt_tcheck registers the commands as they enter the slot
// registers and folds them into its counters one cycle later.
module vt_sched
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32,
    // Banks per rank with timing counters; only the layout run lowers it
    parameter int unsigned TCHECK_KEPT_BANKS = vt_pkg::BANKS_PER_RANK
) (
    input logic clk,
    input logic rst_n,
    input vt_pkg::vt_cfg_t cfg,
    vt_sched_if.sched q,
    vt_maint_if.sched maint,
    vt_act_if.sched act,
    vt_rdtag_if.sched rdtag,
    vt_safe_if.sched safe,
    output vt_row_slot_t row_cmd,
    output vt_col_slot_t col_cmd
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BI_W = $clog2(BANKS);
  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);

  // Look-ahead limits: stage 1 looks two cycles ahead, stage 2 one
  localparam logic [LOOK_W-1:0] AHEAD2 = LOOK_W'(3 * PHASES - 1);
  localparam logic [TCK_W-1:0] GAP2 = TCK_W'(2 * PHASES);
  localparam logic [TCK_W-1:0] GAP1 = TCK_W'(PHASES);

  // Stage 2 takes a column command that can follow its previous pick in the
  // next cycle if that pick lands at phase 0. Stage 3 knows the phase and
  // drops the command when it cannot go, so a rank switch after an early
  // column command costs no idle cycle.
  localparam logic [TCK_W-1:0] COL_GAP1 = TCK_W'(2 * PHASES - 1);

  typedef logic [BI_W-1:0] bank_idx_t;

  // Submodule connections
  vt_tcheck_if #(.NUM_RANKS(NUM_RANKS)) tc ();

  // A modport port cannot be handed on under another modport, so stage 1 and
  // the slot engine get local copies whose views list as outputs only what
  // each of them drives. Members that neither side sees through its modport
  // are tied off, so every member of a copy has a driver.
  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint_view ();

  assign maint_view.abo_req       = maint.abo_req;
  assign maint_view.ref_req       = maint.ref_req;
  assign maint_view.ref_urgent    = maint.ref_urgent;
  assign maint_view.tbl_req       = maint.tbl_req;
  assign maint_view.pwr_req       = maint.pwr_req;
  assign maint_view.abo_block_act = maint.abo_block_act;
  assign maint_view.abo_close     = maint.abo_close;
  assign maint_view.ref_block_act = maint.ref_block_act;
  assign maint_view.ref_close     = maint.ref_close;
  assign maint_view.tbl_block_act = maint.tbl_block_act;
  assign maint_view.tbl_close     = maint.tbl_close;
  assign maint_view.pwr_block_act = maint.pwr_block_act;
  assign maint_view.pwr_close     = maint.pwr_close;
  assign maint_view.abo_col_allow = maint.abo_col_allow;
  assign maint_view.row_issued    = row_cmd;
  assign maint_view.col_issued    = col_cmd;
  assign maint_view.commit_hold   = 1'b0;
  assign maint.lat_wait           = maint_view.lat_wait;
  assign maint.lat_any            = maint_view.lat_any;
  assign maint.lat_bank           = maint_view.lat_bank;
  assign maint.lat_left           = maint_view.lat_left;

  vt_safe_if #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS)
  ) safe_view ();

  assign safe_view.state        = safe.state;
  assign safe_view.start        = safe.start;
  assign safe_view.hold_ahead   = safe.hold_ahead;
  assign safe_view.capped       = safe.capped;
  assign safe_view.busy         = safe.busy;
  assign safe_view.window_open  = 1'b0;
  assign safe_view.period_start = 1'b0;
  assign safe_view.window_err   = 1'b0;
  assign safe_view.zq_window    = 1'b0;
  assign safe_view.zq_busy      = 1'b0;
  assign safe.slot_err          = safe_view.slot_err;

  vt_row_pick_t w2_row;
  vt_col_pick_t w2_col;
  vt_row_pick_t slot_row;
  // verilator lint_off UNUSEDSIGNAL
  // The column address of the issue record is not needed here
  vt_col_pick_t slot_col;
  // verilator lint_on UNUSEDSIGNAL
  logic [BANKS-1:0] bank_open;
  logic [BANKS-1:0][ROW_W-1:0] bank_row;
  logic [BANKS-1:0] close_req;
  logic [NUM_RANKS-1:0] rank_closed;
  logic [BANKS-1:0] hit_pending_q;

  logic [BANKS-1:0] act_soon;
  logic [BANKS-1:0] pre_soon;
  logic [BANKS-1:0] rd_soon;
  logic [BANKS-1:0] wr_soon;
  // Rank-level look-ahead for the maintenance side (vt_sched_maint compares
  // tc.rank_rem itself for now)
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_RANKS-1:0][RK_CMDS-1:0] rank_soon;
  // verilator lint_on UNUSEDSIGNAL
  vt_held_t [BANKS-1:0][CLASSES-1:0] bank_held;
  vt_held_t [NUM_RANKS-1:0][RK_CMDS-1:0] rank_held;
  vt_held_t [NUM_RANKS-1:0][1:0] faw_held;
  logic [NUM_RANKS-1:0] in_pd;
  logic [NUM_RANKS-1:0] in_sr;

  vt_tcheck #(
      .NUM_RANKS (NUM_RANKS),
      .KEPT_BANKS(TCHECK_KEPT_BANKS)
  ) u_tcheck (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .tc(tc.tcheck),
      .act_soon(act_soon),
      .pre_soon(pre_soon),
      .rd_soon(rd_soon),
      .wr_soon(wr_soon),
      .rank_soon(rank_soon),
      .bank_held(bank_held),
      .rank_held(rank_held),
      .faw_held(faw_held),
      .in_pd(in_pd),
      .in_sr(in_sr)
  );

  vt_bank #(
      .NUM_RANKS(NUM_RANKS)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .row_cmd(row_cmd),
      .col_cmd(col_cmd),
      .hit_pending(hit_pending_q),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .close_req(close_req),
      .rank_closed(rank_closed)
  );

  // The checker's per-bank ok and phase outputs are read by monitors only, as
  // the issue stage forms its own from the held counters
  // verilator lint_off UNUSEDSIGNAL
  logic tc_monitor_only;
  assign tc_monitor_only = ^{tc.act_ok, tc.pre_ok, tc.rd_ok, tc.wr_ok, tc.act_phase, tc.pre_phase,
                             tc.rd_phase, tc.wr_phase, tc.rank_ok, tc.rank_phase};
  // verilator lint_on UNUSEDSIGNAL

  assign q.bank_open = bank_open;
  assign q.bank_row = bank_row;

  // Rule tables from the timing set
  logic [COL_REL-1:0] col_ok16_q;
  logic [COL_REL-1:0] col_ok8_q;
  logic [1:0] act_ok16_q;
  logic [1:0] act_ok8_q;

  // rel is {previous write, write, same rank, same bank group}
  function automatic logic [COL_REL-1:0] col_table(vt_timing_t timing, logic [TCK_W-1:0] gap);
    logic [COL_REL-1:0] ok;
    for (int unsigned rel = 0; rel < COL_REL; rel++) begin
      automatic logic [3:0] relation = 4'(rel);
      ok[rel] = col_gap_rule(timing, relation[3], relation[2], relation[1], relation[0]) <= gap;
    end
    return ok;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [1:0] act_table(vt_timing_t timing, logic [TCK_W-1:0] gap);
    return {timing.t_rrd_l <= gap, timing.t_rrd_s <= gap};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_ok16_q <= col_table(TIMING_SET_RESET, GAP2);
      col_ok8_q  <= col_table(TIMING_SET_RESET, COL_GAP1);
      act_ok16_q <= act_table(TIMING_SET_RESET, GAP2);
      act_ok8_q  <= act_table(TIMING_SET_RESET, GAP1);
    end else begin
      col_ok16_q <= col_table(cfg.timing, GAP2);
      col_ok8_q  <= col_table(cfg.timing, COL_GAP1);
      act_ok16_q <= act_table(cfg.timing, GAP2);
      act_ok8_q  <= act_table(cfg.timing, GAP1);
    end
  end

  // Commands past stage 2 that the bank state and the queue have not seen yet:
  // the stage 2 register and the slot registers
  logic [BANKS-1:0] bank_busy;
  logic [NUM_RANKS-1:0] rank_row_busy;
  logic [BANKS-1:0] col_flight_bank;

  always_comb begin
    bank_busy = '0;
    rank_row_busy = '0;
    col_flight_bank = '0;
    if (w2_row.valid) rank_row_busy[w2_row.rank] = 1'b1;
    if (slot_row.valid) rank_row_busy[slot_row.rank] = 1'b1;
    if (w2_col.valid && w2_col.cmd != COL_MRR)
      col_flight_bank[bank_idx_t'(col_bank_of(w2_col))] = 1'b1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_busy[b] = row_touches(w2_row, vt_bank_idx_t'(b)) || row_touches(slot_row, vt_bank_idx_t'(b));
    end
  end

  // Maintenance claims and candidates
  logic [BANKS-1:0] reserved_q;
  logic [BANKS-1:0] reserved_d;
  logic [BANKS-1:0] reserved_left;
  logic [BANKS-1:0] lat_hit_q;
  logic [NUM_RANKS-1:0] block_any;
  logic [NUM_RANKS-1:0] col_mask;
  vt_row_pick_t maint_row_q;
  vt_col_pick_t maint_col_q;
  vt_row_pick_t idle_row_q;

  vt_sched_maint #(
      .NUM_RANKS(NUM_RANKS)
  ) u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .maint(maint_view),
      .tc(tc.sched_maint),
      .rank_closed(rank_closed),
      .bank_open(bank_open),
      .rank_row_busy(rank_row_busy),
      .bank_busy(bank_busy),
      .col_flight_bank(col_flight_bank),
      .close_req(close_req),
      .reserved(reserved_q),
      .reserved_next(reserved_d),
      .reserved_left(reserved_left),
      .lat_hit(lat_hit_q),
      .maint_row_flight((w2_row.valid && w2_row.src == SRC_MAINT) || (slot_row.valid && slot_row.src == SRC_MAINT)),
      .maint_col_flight((w2_col.valid && w2_col.src == SRC_MAINT) || (slot_col.valid && slot_col.src == SRC_MAINT)),
      .block_any(block_any),
      .col_mask(col_mask),
      .maint_row(maint_row_q),
      .maint_col(maint_col_q),
      .idle_row(idle_row_q)
  );

  // Bus mode
  vt_bus_mode_e mode_q;
  logic pick_write;
  logic [RQ_DEPTH-1:0] rq_ready;
  logic [WQ_DEPTH-1:0] wq_writable, wq_drainable;

  vt_sched_drain #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .w2_col(w2_col),
      .slot_col(slot_col),
      .rq_ready(rq_ready),
      .rq_aged(q.rq_aged),
      .wq_writable(wq_writable),
      .wq_drainable(wq_drainable),
      .wq_aged(q.wq_aged),
      .wq_promote(q.wq_promote),
      .pick_write(pick_write),
      .mode(mode_q)
  );

  // Entry eligibility
  logic [RQ_DEPTH-1:0] rq_col_d, rq_act_d, rq_pre_d;
  logic [WQ_DEPTH-1:0] wq_col_d, wq_act_d, wq_pre_d, wq_write_d;
  logic [BANKS-1:0] hit_pending_d;
  logic [BANKS-1:0] drain_hit_d, drain_hit_q;
  logic [BANKS-1:0] wq_hit_pending;
  logic aged_wait_q;
  logic [BANKS-1:0] wq_closed_q;
  logic [BANKS-1:0] ordinary_hit_d, ordinary_hit_q;
  logic [BANKS-1:0] drain_barred;
  logic [BANKS-1:0] first_hit_d, first_hit_q;
  logic [BANKS-1:0] want_close_d, want_close_q;
  logic [BANKS-1:0] lat_hit_d;
  logic [NUM_RANKS-1:0] rank_demand_d;
  logic [NUM_RANKS-1:0] lat_hit_rank;
  logic [NUM_RANKS-1:0] faw_ok0, faw_ok1;
  logic [BANKS-1:0] lat_wait_hit_d;
  logic [BANKS-1:0] moved_wait_hit_d;
  logic lat_held;
  logic [BANKS-1:0] aged_hit_d, aged_hit_q;
  logic [BANKS-1:0] act_last_q;

  // ACT-token holds of this and the previous cycle, and the ports with a token due
  logic [NUM_PORTS-1:0] act_hold_q;
  logic [MAX_PORTS-1:0] act_hold;
  logic [MAX_PORTS-1:0] act_hold_prev;
  logic [MAX_PORTS-1:0] act_token;

  assign act_hold = MAX_PORTS'(act.act_hold);
  assign act_hold_prev = MAX_PORTS'(act_hold_q);

  // Port codes beyond NUM_PORTS are never held, as with act_hold
  always_comb begin
    act_token = '1;
    act_token[NUM_PORTS-1:0] = act.act_token;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_hold_q <= '1;
    end else begin
      act_hold_q <= act.act_hold;
    end
  end

  // An entry's ACT may be paid by its own port or by any port with an entry
  // waiting on it in its line's chain, so a port without tokens holds only
  // its own misses. Scrubs are paid by no port unless promoted.
  function automatic logic all_held(logic [MAX_PORTS-1:0] hold, logic [MAX_PORTS-1:0] payers);
    return (payers & ~hold) == '0;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic col_follow_ok(vt_col_pick_t prev, logic write, vt_line_addr_t a,
                                         logic [COL_REL-1:0] table_ok);
    logic same_rank;
    logic same_bg;
    logic ok;
    same_rank = prev.rank == a.rank;
    same_bg = prev.bg == a.bg;
    ok = table_ok[{prev.cmd==COL_WR, write, same_rank, same_bg}];
    if (!prev.valid) ok = 1'b1;
    return ok;
  endfunction

  function automatic logic act_follow_ok(vt_row_pick_t prev, vt_line_addr_t a,
                                         logic [1:0] table_ok);
    logic ok;
    ok = table_ok[prev.bg==a.bg];
    if (!prev.valid || prev.cmd != ROW_ACT || prev.rank != a.rank) ok = 1'b1;
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      automatic
      logic
      act_in_flight = w2_row.valid && w2_row.cmd == ROW_ACT && w2_row.rank == RANK_W'(r);
      faw_ok0[r] = tc.faw_rem[r][act_in_flight?FAW_ACTS-2 : FAW_ACTS-1] <= AHEAD2;
      faw_ok1[r] = tc.faw_rem[r][act_in_flight?FAW_ACTS-3 : FAW_ACTS-2] <= AHEAD2;
    end
  end

  // Bank owners
  logic [RQ_DEPTH-1:0] behind_miss_q;
  logic [RQ_DEPTH-1:0] behind_hit_q;
  logic [BANKS-1:0] owned_q;

  vt_sched_owner #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .rq_valid(q.rq_valid),
      .rq_aged(q.rq_aged),
      .rq_row_hit(q.rq_row_hit),
      .rq_addr(q.rq_addr),
      .rq_port(q.rq_port),
      .rq_older(q.rq_older),
      .act_hold(act_hold_q),
      .behind_miss(behind_miss_q),
      .behind_hit(behind_hit_q),
      .owned(owned_q)
  );

  // Latency-class reservations
  logic [RQ_DEPTH-1:0] holder_q;
  logic [BANKS-1:0] chain_open_q;
  logic [BANKS-1:0] holder_miss_q;
  logic [RQ_DEPTH-1:0] behind_chain;
  logic [BANKS-1:0] chain_write_d, chain_write_q;

  // Banks with a promoted write ready at the open row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_write_q <= '0;
    end else begin
      chain_write_q <= chain_write_d;
    end
  end

  vt_sched_resv #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_resv (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .rq_addr(q.rq_addr),
      .slot_col(slot_col),
      .rq_valid(q.rq_valid),
      .rq_blocked(q.rq_blocked),
      .rq_row_hit(q.rq_row_hit),
      .rq_lat(q.rq_lat),
      .rq_port(q.rq_port),
      .rq_older(q.rq_older),
      .act_hold(act.act_hold),
      .act_hold_prev(act_hold_q),
      .chain_write(chain_write_q),
      .holder(holder_q),
      .reserved(reserved_q),
      .reserved_next(reserved_d),
      .left(reserved_left),
      .chain_open(chain_open_q),
      .holder_miss(holder_miss_q),
      .behind_chain(behind_chain)
  );

  // Bank turns
  logic [BANKS-1:0] turn_close;
  logic [BANKS-1:0][MAX_PORTS-1:0] turn_act_block;

  vt_sched_turn #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_turn (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .mode(mode_q),
      .rq_valid(q.rq_valid),
      .rq_blocked(q.rq_blocked),
      .rq_row_hit(q.rq_row_hit),
      .rq_aged(q.rq_aged),
      .rq_addr(q.rq_addr),
      .wq_addr(q.wq_addr),
      .rq_port(q.rq_port),
      .wq_valid(q.wq_valid),
      .wq_blocked(q.wq_blocked),
      .wq_row_hit(q.wq_row_hit),
      .wq_aged(q.wq_aged),
      .wq_port(q.wq_port),
      .wq_scrub(q.wq_scrub),
      .wq_need_rmw_rd(q.wq_need_rmw_rd),
      .wq_wr_ready(q.wq_wr_ready),
      .block_any(block_any),
      .reserved(reserved_q),
      .act_hold(act_hold_q),
      .bank_open(bank_open),
      .row_cmd(row_cmd),
      .col_pick(w2_col),
      .act_valid(act.act_valid),
      .act_port(act.act_port),
      .close(turn_close),
      .act_block(turn_act_block)
  );

  // Banks whose last row command was a WQ entry's PRE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_closed_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (row_touches(slot_row, vt_bank_idx_t'(b))) begin
          wq_closed_q[b] <= slot_row.cmd == ROW_PRE && slot_row.src == SRC_QUEUE && slot_row.from_wq;
        end
      end
    end
  end

  // Banks opened on the slot in the previous cycle. Their hit flags reach
  // stage 1 only now, so no queue PRE is set up for them in this cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_last_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        act_last_q[b] <= row_touches(slot_row, vt_bank_idx_t'(b)) && slot_row.cmd == ROW_ACT;
      end
    end
  end

  // While an aged read waits in a drain, a queued read hit that cannot issue
  // there does not keep its row open against a WQ miss. Otherwise the drain's
  // writes to that bank wait for WR_AGE_CAP with the bus held in the drain,
  // and the aged read waits with them. Without an aged read the hits keep
  // their row, so a drain does not turn them into misses.
  assign wq_hit_pending = (mode_q == MODE_DRAIN && aged_wait_q) ? drain_hit_q : hit_pending_q;

  // Banks where a drain cannot serve a write miss that is not urgent. The
  // miss may not close a row that ordinary reads hit while no aged read
  // waits, nor open a bank that an aged read owns unless a WQ entry closed
  // it. Those reads cannot issue before the drain ends, so we leave such
  // misses out of the drain count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ordinary_hit_q <= '0;
    end else begin
      ordinary_hit_q <= ordinary_hit_d;
    end
  end

  assign drain_barred = (bank_open & ordinary_hit_q & ~turn_close & {BANKS{!aged_wait_q}})
      | (~bank_open & owned_q & ~wq_closed_q);

  // The hold arrives late from admission, so it is applied to each entry's
  // ACT and PRE eligibility with a single gate. The wide per-bank close
  // request, the drain count and read readiness take act_token instead. At
  // QOS_ACT_BURST 1 the hold lifts here one cycle in up to 3 * NUM_SUBCH, and
  // a drain counted from those cycles would end before the next one. These
  // terms only steer columns and the bus mode, so no ACT goes without a token.
  always_comb begin
    hit_pending_d = '0;
    aged_hit_d = '0;
    drain_hit_d = '0;
    ordinary_hit_d = '0;
    first_hit_d = '0;
    want_close_d = '0;
    lat_wait_hit_d = '0;
    moved_wait_hit_d = '0;
    rank_demand_d = '0;
    lat_hit_rank = '0;
    chain_write_d = '0;
    lat_held = port_held(act_hold, cfg.lat_port);

    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic vt_line_addr_t a = q.rq_addr[i];
      automatic bank_idx_t b = bank_idx_t'(bank_of(a));
      automatic
      logic
      pend = (w2_col.valid && w2_col.src == SRC_QUEUE && !w2_col.from_wq && w2_col.idx == IDX_W'(i))
          || (slot_col.valid && slot_col.src == SRC_QUEUE && !slot_col.from_wq && slot_col.idx == IDX_W'(i));
      automatic logic live = q.rq_valid[i] && !pend;
      automatic logic ready = live && !q.rq_blocked[i];
      automatic logic holder = holder_q[i];
      automatic logic first = q.rq_lat[i] || q.rq_promote[i];
      automatic logic urgent = first || q.rq_aged[i];
      automatic logic mode_ok = mode_q == MODE_READ || first;
      automatic logic [MAX_PORTS-1:0] payers = q.rq_waiters[i] | MAX_PORTS'(1) << q.rq_port[i];
      automatic logic held = all_held(act_hold, payers);
      automatic logic own_held_q = port_held(act_hold_prev, q.rq_port[i]);
      automatic logic tokenless = all_held(~act_token, payers);
      automatic
      logic
      miss = (ready || (live && holder)) && !q.rq_row_hit[i] && mode_ok && !bank_busy[b]
          && !block_any[a.rank] && (!reserved_q[b] || holder);

      if (q.rq_valid[i]) rank_demand_d[a.rank] = 1'b1;
      if (q.rq_valid[i] && q.rq_row_hit[i]) hit_pending_d[b] = 1'b1;
      if (q.rq_valid[i] && q.rq_row_hit[i] && first) drain_hit_d[b] = 1'b1;
      if (q.rq_valid[i] && q.rq_row_hit[i] && !first) ordinary_hit_d[b] = 1'b1;
      if (ready && q.rq_row_hit[i] && first && mode_ok) first_hit_d[b] = 1'b1;
      // A latency-class hit keeps its row while it waits on a same-line
      // predecessor. Otherwise the row is free for an urgent miss between the
      // predecessor's pick and the read's unblock.
      if (q.rq_valid[i] && q.rq_row_hit[i] && q.rq_lat[i]) first_hit_d[b] = 1'b1;
      if (q.rq_valid[i] && q.rq_lat[i] && !q.rq_blocked[i] && q.rq_row_hit[i]) begin
        if (q.rq_port[i] == cfg.lat_port) lat_wait_hit_d[b] = 1'b1;
        else if (!own_held_q) moved_wait_hit_d[b] = 1'b1;
      end
      if (miss && !tokenless && urgent) want_close_d[b] = 1'b1;
      if (ready && q.rq_lat[i] && q.rq_row_hit[i] && !bank_busy[b] && !col_mask[a.rank])
        lat_hit_rank[a.rank] = 1'b1;

      rq_col_d[i] = ready && q.rq_row_hit[i] && mode_ok && !bank_busy[b] && !col_mask[a.rank]
          && rd_soon[b] && col_follow_ok(w2_col, 1'b0, a, col_ok16_q) &&
          !(want_close_q[b] && !urgent) && !(behind_miss_q[i] && !first)
          && !(turn_close[b] && !urgent)
          && !holder_miss_q[b] && !behind_chain[i];
      rq_act_d[i] = miss && !bank_open[b] && act_soon[b] && act_follow_ok(w2_row, a, act_ok16_q) &&
          faw_ok0[a.rank] && !held && !(behind_miss_q[i] && !first)
          && !(turn_act_block[b][q.rq_port[i]] && !urgent);
      rq_pre_d[i] = miss && bank_open[b] && pre_soon[b] && !col_flight_bank[b]
          && (!hit_pending_q[b] || urgent || turn_close[b]) && !first_hit_q[b] && !held
          && !(behind_hit_q[i] && !first) && !(aged_hit_q[b] && !first) && !act_last_q[b];

      // Aged hits that can issue now keep their row against urgent misses
      if (ready && q.rq_row_hit[i] && q.rq_aged[i] && mode_ok && !(behind_miss_q[i] && !first)) aged_hit_d[b] = 1'b1;
      rq_ready[i] = q.rq_valid[i] && !q.rq_blocked[i] && !q.rq_pred_wq[i]
          && (q.rq_row_hit[i] || !(tokenless || block_any[a.rank]));
    end

    for (int unsigned j = 0; j < WQ_DEPTH; j++) begin
      automatic vt_line_addr_t a = q.wq_addr[j];
      automatic bank_idx_t b = bank_idx_t'(bank_of(a));
      automatic
      logic
      pend = (w2_col.valid && w2_col.src == SRC_QUEUE && w2_col.from_wq && w2_col.idx == IDX_W'(j))
          || (slot_col.valid && slot_col.src == SRC_QUEUE && slot_col.from_wq && slot_col.idx == IDX_W'(j));
      automatic logic live = q.wq_valid[j] && !pend;
      automatic logic rmw = q.wq_need_rmw_rd[j];
      automatic logic write = q.wq_wr_ready[j] && !rmw;
      automatic logic ready = live && !q.wq_blocked[j] && (rmw || write);
      automatic logic urgent = q.wq_aged[j] || q.wq_promote[j];
      automatic logic mode_ok = rmw || mode_q == MODE_DRAIN;
      automatic logic [MAX_PORTS-1:0] payers = q.wq_waiters[j]
          | (q.wq_scrub[j] ? '0 : MAX_PORTS'(1) << q.wq_port[j]);
      automatic logic tenant = q.wq_promote[j] || !q.wq_scrub[j];
      automatic logic held = tenant && all_held(act_hold, payers);
      automatic logic tokenless = tenant && all_held(~act_token, payers);
      automatic
      logic
      miss = ready && !q.wq_row_hit[j] && mode_ok && !bank_busy[b] && !block_any[a.rank]
          && !reserved_q[b];
      // A miss without an ACT token, on a claimed rank, behind a pending
      // same-line write or at a bank the drain cannot serve is no work for a
      // drain. An entry past stage 2 is a hit, so it stays counted until it
      // leaves the queue.
      automatic
      logic
      counted = q.wq_valid[j] && !q.wq_waits_on_read[j] && (q.wq_row_hit[j]
          || !(tokenless || block_any[a.rank] || q.wq_blocked[j] || (drain_barred[b] && !urgent)));

      if (q.wq_valid[j]) rank_demand_d[a.rank] = 1'b1;
      if (q.wq_valid[j] && q.wq_row_hit[j]) begin
        hit_pending_d[b] = 1'b1;
        drain_hit_d[b]   = 1'b1;
      end
      if (ready && q.wq_row_hit[j] && q.wq_promote[j] && mode_ok) first_hit_d[b] = 1'b1;
      if (miss && !tokenless && urgent) want_close_d[b] = 1'b1;
      if (ready && write && q.wq_row_hit[j] && q.wq_promote[j]) chain_write_d[b] = 1'b1;

      wq_write_d[j] = write;
      // A latency-class read waiting on this rank holds the writes off, because
      // each write would push its tWTR out again. The promoted writes at a bank
      // whose holder waits on its chain at the open row are exempt, since the
      // holder cannot go before its chain.
      wq_col_d[j] = ready && q.wq_row_hit[j] && mode_ok && !bank_busy[b] && !col_mask[a.rank]
          && !(write && lat_hit_rank[a.rank] && !(q.wq_promote[j] && chain_open_q[b]))
          && (write ? wr_soon[b] : rd_soon[b]) && col_follow_ok(w2_col, write, a, col_ok16_q) &&
          !(want_close_q[b] && !urgent) && !(turn_close[b] && !urgent)
          && !holder_miss_q[b];
      // A drain write does not open a closed bank that an aged read owns, so
      // the owner's ACT follows its PRE. A bank that a WQ entry closed is
      // exempt, because the owner cannot open it during the drain.
      wq_act_d[j] = miss && !bank_open[b] && act_soon[b] && act_follow_ok(w2_row, a, act_ok16_q) &&
          faw_ok0[a.rank] && !held && !(owned_q[b] && !wq_closed_q[b] && !urgent)
          && !(turn_act_block[b][q.wq_port[j]] && !urgent);
      wq_pre_d[j] = miss && bank_open[b] && pre_soon[b] && !col_flight_bank[b]
          && (!wq_hit_pending[b] || urgent || turn_close[b]) && !first_hit_q[b] && !held
          && !(aged_hit_q[b] && !q.wq_promote[j]) && !act_last_q[b];

      if (ready && q.wq_row_hit[j] && q.wq_aged[j] && mode_ok) aged_hit_d[b] = 1'b1;

      wq_writable[j] = counted && write;
      wq_drainable[j] = counted && (write || rmw);
    end

    lat_hit_d = '0;
    if (cfg.lat_en) lat_hit_d = moved_wait_hit_d | (lat_held ? '0 : lat_wait_hit_d);
  end

  // Stage 1 registers
  logic [RQ_DEPTH-1:0] rq_col_q, rq_act_q, rq_pre_q, rq_lat_q, rq_aged_q;
  logic [WQ_DEPTH-1:0] wq_col_q, wq_act_q, wq_pre_q, wq_write_q, wq_prom_q, wq_aged_q;
  logic [RQ_DEPTH-1:0][BI_W-1:0] rq_bank_q;
  logic [WQ_DEPTH-1:0][BI_W-1:0] wq_bank_q;
  logic [NUM_RANKS-1:0] faw_ok0_q, faw_ok1_q;
  logic [NUM_RANKS-1:0] rank_demand_q;
  logic [NUM_RANKS-1:0] rank_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_col_q <= '0;
      rq_act_q <= '0;
      rq_pre_q <= '0;
      rq_lat_q <= '0;
      rq_aged_q <= '0;
      wq_col_q <= '0;
      wq_act_q <= '0;
      wq_pre_q <= '0;
      wq_write_q <= '0;
      wq_prom_q <= '0;
      wq_aged_q <= '0;
      rq_bank_q <= '0;
      wq_bank_q <= '0;
      faw_ok0_q <= '0;
      faw_ok1_q <= '0;
      hit_pending_q <= '0;
      drain_hit_q <= '0;
      aged_hit_q <= '0;
      aged_wait_q <= 1'b0;
      first_hit_q <= '0;
      want_close_q <= '0;
      lat_hit_q <= '0;
      rank_demand_q <= '0;
      rank_busy_q <= '0;
    end else begin
      rq_col_q   <= rq_col_d;
      rq_act_q   <= rq_act_d;
      rq_pre_q   <= rq_pre_d;
      rq_lat_q   <= q.rq_lat | q.rq_promote;
      rq_aged_q  <= q.rq_aged;
      wq_col_q   <= wq_col_d;
      wq_act_q   <= wq_act_d;
      wq_pre_q   <= wq_pre_d;
      wq_write_q <= wq_write_d;
      wq_prom_q  <= q.wq_promote;
      wq_aged_q  <= q.wq_aged;
      for (int unsigned i = 0; i < RQ_DEPTH; i++) rq_bank_q[i] <= BI_W'(bank_of(q.rq_addr[i]));
      for (int unsigned j = 0; j < WQ_DEPTH; j++) wq_bank_q[j] <= BI_W'(bank_of(q.wq_addr[j]));
      faw_ok0_q <= faw_ok0;
      faw_ok1_q <= faw_ok1;
      hit_pending_q <= hit_pending_d;
      drain_hit_q <= drain_hit_d;
      aged_hit_q <= aged_hit_d;
      aged_wait_q <= |(q.rq_valid & q.rq_aged);
      // At a reserved bank only the holder may PRE, and no other hit holds it
      // back. The holder's own chain hits exactly when the holder does.
      first_hit_q <= first_hit_d & ~reserved_d;
      want_close_q <= want_close_d;
      lat_hit_q <= lat_hit_d;
      rank_demand_q <= rank_demand_d;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        rank_busy_q[r] <= rank_row_busy[r] || tc.rank_timer[r] || (w2_col.valid && w2_col.rank == RANK_W'(r))
            || (slot_col.valid && slot_col.rank == RANK_W'(r));
      end
    end
  end

  assign maint.rank_closed      = rank_closed;
  assign maint.rank_demand      = rank_demand_q;
  assign maint.rank_busy        = rank_busy_q;
  assign maint_view.rank_closed = rank_closed;
  assign maint_view.rank_demand = rank_demand_q;
  assign maint_view.rank_busy   = rank_busy_q;

  // Timing-safe slot engine. While it runs, stage 2 sees no queue entry and
  // picks only maintenance, and the engine's commands take the slots.
  logic safe_on;
  logic slot_busy;
  vt_row_pick_t slot_row_pick;
  logic [PORT_W-1:0] slot_payer;
  vt_col_pick_t slot_col_pick;
  logic fixed_row;
  logic fixed_col;
  logic fixed_col_q;
  logic slot_rd_driven;
  logic credit_swallow;
  logic [$clog2(RDQ_DEPTH+1)-1:0] slot_credits_q;

  vt_sched_slot #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .safe          (safe_view),
      .rq_valid      (q.rq_valid),
      .rq_blocked    (q.rq_blocked),
      .rq_addr       (q.rq_addr),
      .rq_port       (q.rq_port),
      .rq_older      (q.rq_older),
      .rq_waiters    (q.rq_waiters),
      .wq_valid      (q.wq_valid),
      .wq_blocked    (q.wq_blocked),
      .wq_addr       (q.wq_addr),
      .wq_port       (q.wq_port),
      .wq_scrub      (q.wq_scrub),
      .wq_need_rmw_rd(q.wq_need_rmw_rd),
      .wq_wr_ready   (q.wq_wr_ready),
      .wq_older      (q.wq_older),
      .wq_waiters    (q.wq_waiters),
      .abo_block     (maint.abo_block_act),
      .act_hold      (act.act_hold),
      .pre_soon      (pre_soon),
      .maint_close   (col_mask),
      .maint_row_wait(maint_row_q.valid),
      .row_cmd       (row_cmd),
      .col_cmd       (col_cmd),
      .active        (safe_on),
      .busy          (slot_busy),
      .row_pick      (slot_row_pick),
      .row_payer     (slot_payer),
      .col_pick      (slot_col_pick)
  );

  // Stage 2
  logic credit_cancel;
  logic pick_credit_return;
  vt_row_pick_t pick_row;
  vt_col_pick_t pick_col;

  vt_sched_pick #(
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .mode(mode_q),
      .rq_col(safe_on ? '0 : rq_col_q),
      .rq_act(safe_on ? '0 : rq_act_q),
      .rq_pre(safe_on ? '0 : rq_pre_q),
      .rq_lat(rq_lat_q),
      .rq_aged(rq_aged_q),
      .rq_bank(rq_bank_q),
      .rq_older(q.rq_older),
      .wq_col(safe_on ? '0 : wq_col_q),
      .wq_act(safe_on ? '0 : wq_act_q),
      .wq_pre(safe_on ? '0 : wq_pre_q),
      .wq_write(wq_write_q),
      .wq_promote(wq_prom_q),
      .wq_aged(wq_aged_q),
      .wq_bank(wq_bank_q),
      .wq_older(q.wq_older),
      .faw_ok0(faw_ok0_q),
      .faw_ok1(faw_ok1_q),
      .col_ok8(col_ok8_q),
      .act_ok8(act_ok8_q),
      .maint_row(maint_row_q),
      .maint_col(maint_col_q),
      .idle_row(safe_on ? '0 : idle_row_q),
      .credit_return(pick_credit_return),
      .credit_cancel(credit_cancel && !fixed_col_q),
      .row_pick(pick_row),
      .col_pick(pick_col),
      .col_write(pick_write)
  );

  // Slot commands take the slots, but maintenance picks of stage 2 keep them
  // over a slot ACT or column command, which then sets the configuration error.
  // The entry close holds its PRE back while a maintenance candidate is on its
  // way, so it never displaces one.
  // A read's RDQ credit is taken by stage 2 only, so the returns of slot reads
  // are kept from its count.

  always_comb begin
    fixed_row = slot_row_pick.valid && (slot_row_pick.cmd == ROW_PRE || !pick_row.valid);
    fixed_col = slot_col_pick.valid && !pick_col.valid;
    w2_row = fixed_row ? slot_row_pick : pick_row;
    w2_col = fixed_col ? slot_col_pick : pick_col;
  end

  assign slot_rd_driven = fixed_col_q && col_cmd.valid && col_cmd.cmd == COL_RD;
  assign credit_swallow = rdtag.credit_return && slot_credits_q != '0;
  assign pick_credit_return = rdtag.credit_return && !credit_swallow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fixed_col_q <= 1'b0;
      slot_credits_q <= '0;
    end else begin
      fixed_col_q <= fixed_col;
      slot_credits_q <= slot_credits_q + $bits(
          slot_credits_q
      )'(slot_rd_driven) - $bits(
          slot_credits_q
      )'(credit_swallow);
    end
  end

  assign safe.busy = slot_busy || slot_credits_q != '0;

  // ACT tokens are reserved from the pick on. The pick register's ACT is reported, and
  // admission has reserved a token for every port that was not held in the stage-1 cycle
  // of that pick. So the ACT is debited to the entry's own port if it was allowed then,
  // else to the lowest allowed port waiting on the entry. A port waits on an entry until
  // the entry leaves, so the ports stage 1 saw are still there. A scrub counts as a
  // tenant only if it was promoted in that cycle. A slot ACT is always debited to the
  // slot owner, as the engine checked only its hold, also when the entry is the head
  // of another port's chain that the owner waits on.
  logic [WQ_DEPTH-1:0] wq_prom_picked;
  logic [MAX_PORTS-1:0] act_hold_picked;
  logic [PORT_W-1:0] row_own;
  logic [MAX_PORTS-1:0] row_waiters;
  logic row_own_pays;
  logic [MAX_PORTS-1:0] row_lenders;
  logic [PORT_W-1:0] row_payer;
  logic row_paid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_prom_picked <= '0;
      act_hold_picked <= '1;
    end else begin
      wq_prom_picked <= wq_prom_q;
      act_hold_picked <= act_hold_prev;
    end
  end

  always_comb begin
    if (w2_row.from_wq) begin
      row_own = q.wq_port[WQ_W'(w2_row.idx)];
      row_waiters = q.wq_waiters[WQ_W'(w2_row.idx)];
      row_own_pays = !q.wq_scrub[WQ_W'(w2_row.idx)];
      row_paid = row_own_pays || wq_prom_picked[WQ_W'(w2_row.idx)];
    end else begin
      row_own = q.rq_port[RQ_W'(w2_row.idx)];
      row_waiters = q.rq_waiters[RQ_W'(w2_row.idx)];
      row_own_pays = 1'b1;
      row_paid = 1'b1;
    end
    row_lenders = row_waiters & ~act_hold_picked;
    row_payer = fixed_row ? slot_payer : row_own;
    if (!fixed_row && !(row_own_pays && !port_held(act_hold_picked, row_own))) begin
      for (int p = MAX_PORTS - 1; p >= 0; p--) begin
        if (row_lenders[p]) row_payer = PORT_W'(p);
      end
    end
  end

  assign act.pick_act = w2_row.valid && w2_row.cmd == ROW_ACT && w2_row.src == SRC_QUEUE;

  // Stage 3
  vt_sched_issue #(
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .row_pick(w2_row),
      .col_pick(w2_col),
      .fixed_row(fixed_row),
      .fixed_col(fixed_col),
      .block_act(block_any),
      .col_drive(maint.abo_col_drive),
      .rq_valid(q.rq_valid),
      .rq_addr(q.rq_addr),
      .rq_port(q.rq_port),
      .rq_tag(q.rq_tag),
      .wq_valid(q.wq_valid),
      .wq_addr(q.wq_addr),
      .wq_port(q.wq_port),
      .wq_scrub(q.wq_scrub),
      .row_payer(row_payer),
      .row_paid(row_paid),
      .bank_held(bank_held),
      .rank_held(rank_held),
      .faw_held(faw_held),
      .in_pd(in_pd),
      .in_sr(in_sr),
      .tc(tc.sched),
      .credit_cancel(credit_cancel),
      .slot_row(slot_row),
      .slot_col(slot_col),
      .row_cmd(row_cmd),
      .col_cmd(col_cmd),
      .col_tag(rdtag.tag),
      .col_push(rdtag.push),
      .act_valid(act.act_valid),
      .act_port(act.act_port),
      .act_rank(act.act_rank),
      .act_bg(act.act_bg),
      .act_bank(act.act_bank)
  );

  // Slot reports
  assign q.row_issued = row_cmd;
  assign q.col_issued = col_cmd;
  assign q.col_from_wq = slot_col.from_wq;
  assign q.col_wq_idx = WQ_IDX_W'(slot_col.idx);
  assign q.col_rq_idx = RQ_IDX_W'(slot_col.idx);
  assign q.col_rmw_rd = slot_col.rmw;
  assign maint.row_issued = row_cmd;
  assign maint.col_issued = col_cmd;

endmodule
