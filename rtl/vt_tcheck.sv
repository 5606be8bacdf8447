// Inter-command timing of one subchannel at tCK resolution.
// We keep one down-counter per bank and command class, and per rank and
// rank-level command, holding the tCK still to wait from the start of the
// cycle; it falls by eight each cycle. Issued commands are registered first and
// fold into the counters a cycle later, so the outputs add the loads of the
// registered command to the counters. Every counter is already the largest of
// the rules that apply to its command, so no output needs a chain of maxima.
module vt_tcheck
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    // Banks per rank that get counters, the lowest indices first. Only the
    // layout run sets it lower, to fit the machine. A bank above it is never
    // ready.
    parameter int unsigned KEPT_BANKS = BANKS_PER_RANK,
    localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK,
    localparam int unsigned KEPT = NUM_RANKS * KEPT_BANKS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the timing set is used
    input  vt_pkg::vt_cfg_t       cfg,
    // verilator lint_on UNUSEDSIGNAL
           vt_tcheck_if.tcheck    tc,
    // Can go within two cycles (remaining time at most AHEAD2)
    output logic      [BANKS-1:0] act_soon,
    output logic      [BANKS-1:0] pre_soon,
    output logic      [BANKS-1:0] rd_soon,
    output logic      [BANKS-1:0] wr_soon,
    output logic [NUM_RANKS-1:0][RK_CMDS-1:0] rank_soon,
    // Counters without the previous cycle's commands, for the issue stage
    output vt_held_t [BANKS-1:0][CLASSES-1:0] bank_held,
    output vt_held_t [NUM_RANKS-1:0][RK_CMDS-1:0] rank_held,
    // Third and fourth most recent ACT of the window
    output vt_held_t [NUM_RANKS-1:0][1:0] faw_held,
    output logic [NUM_RANKS-1:0] in_pd,
    output logic [NUM_RANKS-1:0] in_sr
);

  localparam logic [TCK_W-1:0] CYCLE_TCK = TCK_W'(PHASES);
  localparam logic [TCK_W-1:0] AHEAD2 = TCK_W'(3 * PHASES - 1);
  localparam logic [TCK_W-1:0] SOON_CAP = TCK_W'(4 * PHASES);

  typedef logic [TCK_W-1:0] tck_t;

  // The refresh intervals belong to the refresh owner
  // verilator lint_off UNUSEDSIGNAL
  vt_timing_t t_cfg;
  vt_timing_t t;
  vt_timing_t t_soon_q;
  // verilator lint_on UNUSEDSIGNAL
  assign t_cfg = cfg.timing;

  // Rule pairs that one command sets at once, and the cut copy for the look-ahead
  tck_t rc_rrd_q;
  tck_t rc_rrd_soon_q;

  // We work from a registered copy of the timing set, because the rules feed
  // deep sums and the unit inputs arrive late. A new set takes effect a cycle
  // after it is live in cfg, while the timing commit still holds every bank
  // closed. Reset loads the register reset values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t <= TIMING_SET_RESET;
      rc_rrd_q <= rc_rrd_rule(TIMING_SET_RESET, '1);
      rc_rrd_soon_q <= rc_rrd_rule(TIMING_SET_RESET, SOON_CAP);
      t_soon_q <= capped_rules(TIMING_SET_RESET, SOON_CAP);
    end else begin
      t <= t_cfg;
      rc_rrd_q <= rc_rrd_rule(t_cfg, '1);
      rc_rrd_soon_q <= rc_rrd_rule(t_cfg, SOON_CAP);
      t_soon_q <= capped_rules(t_cfg, SOON_CAP);
    end
  end

  function automatic tck_t fall(tck_t value);
    return (value > CYCLE_TCK) ? value - CYCLE_TCK : '0;
  endfunction

  function automatic tck_t max2(tck_t a, tck_t b);
    return (a > b) ? a : b;
  endfunction

  // Three-way maximum with the compares side by side
  function automatic tck_t max3(tck_t a, tck_t b, tck_t c);
    logic ab;
    logic ac;
    logic bc;
    ab = a >= b;
    ac = a >= c;
    bc = b >= c;
    return (ab && ac) ? a : bc ? b : c;
  endfunction

  function automatic logic [LOOK_W-1:0] lmax(logic [LOOK_W-1:0] a, logic [LOOK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // A rule cut to SOON_CAP fits in SOON_W bits. The command one cycle back
  // allows the look-ahead when phase + rule - 8 <= AHEAD2.
  localparam int unsigned SOON_W = $clog2(4 * PHASES) + 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic soon_after(logic [PHASE_W-1:0] phase, tck_t rule);
    logic [SOON_W:0] sum;
    sum = {1'b0, rule[SOON_W-1:0]} + (SOON_W + 1)'(phase);
    return sum <= (SOON_W + 1)'(AHEAD2 + CYCLE_TCK);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Rank-wide waits behind rank_timer
  function automatic tck_t timer_rule(vt_row_cmd_e cmd);
    return (cmd == ROW_REFSB) ? t.t_rfcsb : rank_any(t, cmd, 1'b1);
  endfunction

  // Commands of the previous cycle; the address fields are not timing inputs
  // verilator lint_off UNUSEDSIGNAL
  vt_row_slot_t x_row;
  vt_col_slot_t x_col;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_row <= '0;
      x_col <= '0;
    end else begin
      x_row <= tc.row;
      x_col <= tc.col;
    end
  end

  // Counters without the previous cycle's commands
  tck_t [KEPT-1:0][CLASSES-1:0] bank_q, bank_d;
  tck_t [NUM_RANKS-1:0][RK_CMDS-1:0] rank_q, rank_d;
  tck_t [NUM_RANKS-1:0][FAW_ACTS-1:0] faw_q, faw_d;
  tck_t [NUM_RANKS-1:0] timer_q, timer_d;
  logic [NUM_RANKS-1:0] in_pd_q, in_pd_d;
  logic [NUM_RANKS-1:0] in_sr_q, in_sr_d;

  // Loads of the previous cycle's commands, per bank and class
  tck_t [KEPT-1:0][CLASSES-1:0] bank_row1, bank_row2, bank_col1, bank_col2;
  tck_t [NUM_RANKS-1:0][RK_CMDS-1:0] rank_row1, rank_row2, rank_col1, rank_col2;
  tck_t [NUM_RANKS-1:0] timer1, timer2;
  logic [NUM_RANKS-1:0] faw_shift;
  logic [KEPT-1:0][CLASSES-1:0] bank_new_soon;
  logic [NUM_RANKS-1:0][RK_CMDS-1:0] rank_new_soon;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      automatic logic row_here = x_row.valid && x_row.rank == RANK_W'(r);
      automatic logic col_here = x_col.rank == RANK_W'(r);

      for (int unsigned i = 0; i < KEPT_BANKS; i++) begin
        automatic int unsigned b = r * KEPT_BANKS + i;
        automatic logic [BG_W-1:0] g = BG_W'(i / BANK_IDX);
        automatic logic [BA_W-1:0] k = BA_W'(i % BANK_IDX);
        automatic logic row_bg = x_row.bg == g;
        automatic logic row_idx = x_row.bank == k;
        automatic logic col_bg = x_col.bg == g;
        automatic logic col_bank = col_here && col_bg && x_col.bank == k;
        for (int unsigned c = 0; c < CLASSES; c++) begin
          automatic tck_t row_rule = row_here ? row_rule_bank(
              t, rc_rrd_q, vt_class_e'(c), x_row.cmd, row_bg, row_bg && row_idx, row_idx
          ) : '0;
          automatic tck_t col_rule = x_col.valid ? col_rule_bank(
              t, vt_class_e'(c), x_col.cmd, col_here, col_bg, col_bank
          ) : '0;
          automatic tck_t row_soon = row_here ? row_rule_bank(
              t_soon_q, rc_rrd_soon_q, vt_class_e'(c), x_row.cmd, row_bg, row_bg && row_idx, row_idx
          ) : '0;
          automatic tck_t col_soon = x_col.valid ? col_rule_bank(
              t_soon_q, vt_class_e'(c), x_col.cmd, col_here, col_bg, col_bank
          ) : '0;
          bank_row1[b][c] = load_at(x_row.phase, row_rule, 1);
          bank_row2[b][c] = load_at(x_row.phase, row_rule, 2);
          bank_col1[b][c] = load_at(x_col.phase, col_rule, 1);
          bank_col2[b][c] = load_at(x_col.phase, col_rule, 2);
          bank_new_soon[b][c] = soon_after(x_row.phase, row_soon) && soon_after(x_col.phase, col_soon);
        end
      end

      for (int unsigned c = 0; c < RK_CMDS; c++) begin
        automatic tck_t row_rule = row_here ? row_rule_rank(t, vt_rank_cmd_e'(c), x_row.cmd, x_row.bank) : '0;
        automatic tck_t col_rule = x_col.valid ? col_rule_rank(
            t, vt_rank_cmd_e'(c), x_col.cmd, col_here, x_col.bg == '0
        ) : '0;
        automatic tck_t row_soon = row_here ? row_rule_rank(t_soon_q, vt_rank_cmd_e'(c), x_row.cmd, x_row.bank)
            : '0;
        automatic tck_t col_soon = x_col.valid ? col_rule_rank(
            t_soon_q, vt_rank_cmd_e'(c), x_col.cmd, col_here, x_col.bg == '0
        ) : '0;
        rank_row1[r][c] = load_at(x_row.phase, row_rule, 1);
        rank_row2[r][c] = load_at(x_row.phase, row_rule, 2);
        rank_col1[r][c] = load_at(x_col.phase, col_rule, 1);
        rank_col2[r][c] = load_at(x_col.phase, col_rule, 2);
        rank_new_soon[r][c] = soon_after(x_row.phase, row_soon) && soon_after(x_col.phase, col_soon);
      end

      timer1[r] = row_here ? load_at(x_row.phase, timer_rule(x_row.cmd), 1) : '0;
      timer2[r] = row_here ? load_at(x_row.phase, timer_rule(x_row.cmd), 2) : '0;
      faw_shift[r] = row_here && x_row.cmd == ROW_ACT;

      // Power states
      in_pd_d[r] = row_here ? pd_after(in_pd_q[r], x_row.cmd) : in_pd_q[r];
      in_sr_d[r] = row_here ? sr_after(in_sr_q[r], x_row.cmd) : in_sr_q[r];
    end
  end

  // Next state
  always_comb begin
    for (int unsigned b = 0; b < KEPT; b++) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        bank_d[b][c] = max3(fall(bank_q[b][c]), bank_row2[b][c], bank_col2[b][c]);
      end
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned c = 0; c < RK_CMDS; c++) begin
        rank_d[r][c] = max3(fall(rank_q[r][c]), rank_row2[r][c], rank_col2[r][c]);
      end
      timer_d[r] = max2(fall(timer_q[r]), timer2[r]);

      // Four-ACT window, most recent first
      for (int unsigned j = 0; j < FAW_ACTS; j++) faw_d[r][j] = fall(faw_q[r][j]);
      if (faw_shift[r]) begin
        faw_d[r][0] = load_at(x_row.phase, t.t_faw, 2);
        for (int unsigned j = 1; j < FAW_ACTS; j++) faw_d[r][j] = fall(faw_q[r][j-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q  <= '0;
      rank_q  <= '0;
      faw_q   <= '0;
      timer_q <= '0;
      in_pd_q <= '0;
      in_sr_q <= '0;
    end else begin
      bank_q  <= bank_d;
      rank_q  <= rank_d;
      faw_q   <= faw_d;
      timer_q <= timer_d;
      in_pd_q <= in_pd_d;
      in_sr_q <= in_sr_d;
    end
  end

  // Readiness this cycle: counters and the previous cycle's loads
  logic busy0;
  logic [LOOK_W-1:0] floor0;
  tck_t [NUM_RANKS-1:0][FAW_ACTS-1:0] faw_now;

  // A two-tCK command at phase 7 spills into phase 0
  assign busy0 = (x_row.valid && row_cmd_is_long(x_row.cmd) && x_row.phase == PHASE_W'(PHASES - 1)) ||
      (x_col.valid && x_col.phase == PHASE_W'(PHASES - 1));
  assign floor0 = LOOK_W'(busy0);

  function automatic logic [LOOK_W-1:0] gate(logic [LOOK_W-1:0] rem, logic legal);
    return legal ? rem : LOOK_MAX;
  endfunction

  function automatic logic [LOOK_W-1:0] now3(tck_t held, tck_t row_load, tck_t col_load,
                                             logic [LOOK_W-1:0] extra);
    return lmax(lmax(look(held), look(row_load)), lmax(look(col_load), extra));
  endfunction

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned j = 0; j < FAW_ACTS; j++) begin
        if (!faw_shift[r]) faw_now[r][j] = faw_q[r][j];
        else if (j == 0) faw_now[r][j] = load_at(x_row.phase, t.t_faw, 1);
        else faw_now[r][j] = faw_q[r][j-1];
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      automatic logic awake = !in_pd_d[r] && !in_sr_d[r];
      automatic logic [LOOK_W-1:0] faw_last = lmax(look(faw_now[r][FAW_ACTS-1]), floor0);
      for (int unsigned i = 0; i < KEPT_BANKS; i++) begin
        automatic int unsigned b = r * BANKS_PER_RANK + i;
        automatic int unsigned k = r * KEPT_BANKS + i;
        tc.act_rem[b] = gate(now3(bank_q[k][CLS_ACT], bank_row1[k][CLS_ACT], bank_col1[k][CLS_ACT], faw_last),
                             awake);
        tc.pre_rem[b] = gate(now3(bank_q[k][CLS_PRE], bank_row1[k][CLS_PRE], bank_col1[k][CLS_PRE], floor0),
                             awake);
        tc.rd_rem[b] = gate(now3(bank_q[k][CLS_RD], bank_row1[k][CLS_RD], bank_col1[k][CLS_RD], floor0),
                            awake);
        tc.wr_rem[b] = gate(now3(bank_q[k][CLS_WR], bank_row1[k][CLS_WR], bank_col1[k][CLS_WR], floor0),
                            awake);
      end
      for (int unsigned i = KEPT_BANKS; i < BANKS_PER_RANK; i++) begin
        automatic int unsigned b = r * BANKS_PER_RANK + i;
        tc.act_rem[b] = LOOK_MAX;
        tc.pre_rem[b] = LOOK_MAX;
        tc.rd_rem[b] = LOOK_MAX;
        tc.wr_rem[b] = LOOK_MAX;
      end
      for (int unsigned c = 0; c < RK_CMDS; c++) begin
        automatic vt_rank_cmd_e kind = vt_rank_cmd_e'(c);
        automatic logic legal = (kind == RK_PDX) ? in_pd_d[r] : (kind == RK_SRX) ? in_sr_d[r] : awake;
        tc.rank_rem[r][c] = gate(now3(rank_q[r][c], rank_row1[r][c], rank_col1[r][c], floor0), legal);
      end
      for (int unsigned j = 0; j < FAW_ACTS; j++) tc.faw_rem[r][j] = look(faw_now[r][j]);
      tc.rank_timer[r] = timer_q[r] != '0 || timer1[r] != '0;
    end
  end

  // Can go this cycle, earliest phase, and the two-cycle look-ahead
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      tc.act_ok[b] = tc.act_rem[b] < LOOK_W'(PHASES);
      tc.pre_ok[b] = tc.pre_rem[b] < LOOK_W'(PHASES);
      tc.rd_ok[b] = tc.rd_rem[b] < LOOK_W'(PHASES);
      tc.wr_ok[b] = tc.wr_rem[b] < LOOK_W'(PHASES);
      tc.act_phase[b] = tc.act_rem[b][PHASE_W-1:0];
      tc.pre_phase[b] = tc.pre_rem[b][PHASE_W-1:0];
      tc.rd_phase[b] = tc.rd_rem[b][PHASE_W-1:0];
      tc.wr_phase[b] = tc.wr_rem[b][PHASE_W-1:0];
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned c = 0; c < RK_CMDS; c++) begin
        tc.rank_ok[r][c] = tc.rank_rem[r][c] < LOOK_W'(PHASES);
        tc.rank_phase[r][c] = tc.rank_rem[r][c][PHASE_W-1:0];
      end
    end
  end

  // Look-ahead by parts: each part is compared on its own, so no maximum is
  // formed, and the previous cycle's loads use the cut rules
  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      automatic logic awake = !in_pd_d[r] && !in_sr_d[r];
      automatic logic faw_soon = faw_now[r][FAW_ACTS-1] <= AHEAD2;
      for (int unsigned i = 0; i < KEPT_BANKS; i++) begin
        automatic int unsigned k = r * KEPT_BANKS + i;
        act_soon[r*BANKS_PER_RANK+i] = awake && faw_soon && bank_q[k][CLS_ACT] <= AHEAD2 &&
            bank_new_soon[k][CLS_ACT];
        pre_soon[r*BANKS_PER_RANK+i] = awake && bank_q[k][CLS_PRE] <= AHEAD2 && bank_new_soon[k][CLS_PRE];
        rd_soon[r*BANKS_PER_RANK+i] = awake && bank_q[k][CLS_RD] <= AHEAD2 && bank_new_soon[k][CLS_RD];
        wr_soon[r*BANKS_PER_RANK+i] = awake && bank_q[k][CLS_WR] <= AHEAD2 && bank_new_soon[k][CLS_WR];
      end
      for (int unsigned i = KEPT_BANKS; i < BANKS_PER_RANK; i++) begin
        act_soon[r*BANKS_PER_RANK+i] = 1'b0;
        pre_soon[r*BANKS_PER_RANK+i] = 1'b0;
        rd_soon[r*BANKS_PER_RANK+i] = 1'b0;
        wr_soon[r*BANKS_PER_RANK+i] = 1'b0;
      end
      for (int unsigned c = 0; c < RK_CMDS; c++) begin
        automatic vt_rank_cmd_e kind = vt_rank_cmd_e'(c);
        automatic logic legal = (kind == RK_PDX) ? in_pd_d[r] : (kind == RK_SRX) ? in_sr_d[r] : awake;
        rank_soon[r][c] = legal && rank_q[r][c] <= AHEAD2 && rank_new_soon[r][c];
      end
    end
  end

  // Counters for the issue stage, which adds the previous cycle's loads itself
  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned i = 0; i < KEPT_BANKS; i++) begin
        for (int unsigned c = 0; c < CLASSES; c++) begin
          bank_held[r*BANKS_PER_RANK+i][c] = held_of(bank_q[r*KEPT_BANKS+i][c]);
        end
      end
      for (int unsigned i = KEPT_BANKS; i < BANKS_PER_RANK; i++) begin
        for (int unsigned c = 0; c < CLASSES; c++) bank_held[r*BANKS_PER_RANK+i][c] = held_of('1);
      end
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned c = 0; c < RK_CMDS; c++) rank_held[r][c] = held_of(rank_q[r][c]);
      faw_held[r][0] = held_of(faw_q[r][FAW_ACTS-2]);
      faw_held[r][1] = held_of(faw_q[r][FAW_ACTS-1]);
    end
  end

  assign in_pd = in_pd_q;
  assign in_sr = in_sr_q;
  assign tc.busy0 = busy0;
  assign tc.pair_ok = pair_legal(tc.row, tc.col);

endmodule
