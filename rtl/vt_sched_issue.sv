// Scheduler stage 3: full commands, final timing check and the slot registers.
// The stage 2 winners are checked at tCK resolution and get their earliest
// phases. vt_tcheck's counters hold every command up to two cycles back, and we
// add the rules of the previous cycle's commands (still in the slot registers)
// for the two winners only, with rules cut to 16 tCK so that the adders stay
// narrow. When the row and column commands would overlap on the CA bus we try
// the column first, then the row first, and otherwise drop one of them (the
// queue's, before maintenance).
module vt_sched_issue
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the timing set is used
    input  vt_pkg::vt_cfg_t                               cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  vt_row_pick_t                                  row_pick,
    input  vt_col_pick_t                                  col_pick,
    // Timing-safe slot commands go at their fixed phase or not at all
    input  logic                                          fixed_row,
    input  logic                                          fixed_col,
    input  logic              [NUM_RANKS-1:0]             block_act,
    input  logic              [NUM_RANKS-1:0]             col_drive,
    input  logic              [ RQ_DEPTH-1:0]             rq_valid,
    input  vt_line_addr_t     [ RQ_DEPTH-1:0]             rq_addr,
    input  logic              [ RQ_DEPTH-1:0][PORT_W-1:0] rq_port,
    input  logic              [ RQ_DEPTH-1:0][ TAG_W-1:0] rq_tag,
    input  logic              [ WQ_DEPTH-1:0]             wq_valid,
    input  vt_line_addr_t     [ WQ_DEPTH-1:0]             wq_addr,
    input  logic              [ WQ_DEPTH-1:0][PORT_W-1:0] wq_port,
    input  logic              [ WQ_DEPTH-1:0]             wq_scrub,
    // Port debited for the row pick's ACT, and whether a port pays for it at all
    input  logic              [   PORT_W-1:0]             row_payer,
    input  logic                                          row_paid,
    input  vt_held_t [NUM_RANKS*BANKS_PER_RANK-1:0][CLASSES-1:0] bank_held,
    input  vt_held_t [NUM_RANKS-1:0][RK_CMDS-1:0]         rank_held,
    input  vt_held_t [NUM_RANKS-1:0][1:0]                 faw_held,
    input  logic              [NUM_RANKS-1:0]             in_pd,
    input  logic              [NUM_RANKS-1:0]             in_sr,
           vt_tcheck_if.sched                             tc,
    output logic                                          credit_cancel,
    output vt_row_pick_t                                  slot_row,
    output vt_col_pick_t                                  slot_col,
    output vt_row_slot_t                                  row_cmd,
    output vt_col_slot_t                                  col_cmd,
    output vt_rdtag_t                                     col_tag,
    output logic                                          col_push,
    output logic                                          act_valid,
    output logic              [   PORT_W-1:0]             act_port,
    output logic              [   RANK_W-1:0]             act_rank,
    output logic              [     BG_W-1:0]             act_bg,
    output logic              [     BA_W-1:0]             act_bank
);

  localparam int unsigned BI_W = $clog2(NUM_RANKS * BANKS_PER_RANK);
  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);

  // Entry fields of the winners; only the row of row_addr is used
  // verilator lint_off UNUSEDSIGNAL
  vt_line_addr_t row_addr;
  // verilator lint_on UNUSEDSIGNAL
  vt_line_addr_t col_addr;
  logic row_entry_live;
  logic col_entry_live;
  logic [PORT_W-1:0] col_port;
  logic [BI_W-1:0] row_bank;
  logic [BI_W-1:0] col_bank;

  always_comb begin
    if (row_pick.from_wq) begin
      row_addr = wq_addr[WQ_W'(row_pick.idx)];
      row_entry_live = wq_valid[WQ_W'(row_pick.idx)];
    end else begin
      row_addr = rq_addr[RQ_W'(row_pick.idx)];
      row_entry_live = rq_valid[RQ_W'(row_pick.idx)];
    end
    if (col_pick.from_wq) begin
      col_addr = wq_addr[WQ_W'(col_pick.idx)];
      col_entry_live = wq_valid[WQ_W'(col_pick.idx)];
      col_port = wq_port[WQ_W'(col_pick.idx)];
    end else begin
      col_addr = rq_addr[RQ_W'(col_pick.idx)];
      col_entry_live = rq_valid[RQ_W'(col_pick.idx)];
      col_port = rq_port[RQ_W'(col_pick.idx)];
    end
    if (row_pick.src != SRC_QUEUE) row_entry_live = 1'b1;
    if (col_pick.src != SRC_QUEUE) col_entry_live = 1'b1;
    row_bank = BI_W'({row_pick.rank, row_pick.bg, row_pick.bank});
    col_bank = BI_W'(col_bank_of(col_pick));
  end

  // Rules cut to 16 tCK
  localparam logic [TCK_W-1:0] SHORT_CAP = TCK_W'(2 * PHASES);

  // verilator lint_off UNUSEDSIGNAL
  vt_timing_t t_short_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [TCK_W-1:0] rc_rrd_short_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_short_q <= capped_rules(TIMING_SET_RESET, SHORT_CAP);
      rc_rrd_short_q <= rc_rrd_rule(TIMING_SET_RESET, SHORT_CAP);
    end else begin
      t_short_q <= capped_rules(cfg.timing, SHORT_CAP);
      rc_rrd_short_q <= rc_rrd_rule(cfg.timing, SHORT_CAP);
    end
  end

  // A cut rule fits in SHORT_W bits, so the load of the previous cycle's
  // command is a narrow sum
  localparam int unsigned SHORT_W = $clog2(2 * PHASES) + 1;

  // verilator lint_off UNUSEDSIGNAL
  function automatic vt_held_t short_wait(logic [PHASE_W-1:0] phase, logic [TCK_W-1:0] rule);
    logic [SHORT_W:0] sum;
    sum = {1'b0, rule[SHORT_W-1:0]} + (SHORT_W + 1)'(phase);
    return '{late: sum >= (SHORT_W + 1)'(2 * PHASES),
             phase: (sum >= (SHORT_W + 1)'(PHASES)) ? sum[PHASE_W-1:0] : '0};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Phases a command may take: a thermometer, so several waits combine by AND
  function automatic logic [PHASES-1:0] allowed(vt_held_t wait_for);
    logic [PHASES-1:0] mask;
    for (int unsigned k = 0; k < PHASES; k++) mask[k] = !wait_for.late && PHASE_W'(k) >= wait_for.phase;
    return mask;
  endfunction

  function automatic logic [PHASE_W-1:0] first(logic [PHASES-1:0] mask);
    logic [PHASE_W-1:0] phase;
    phase = '0;
    for (int unsigned k = PHASES; k > 0; k--) if (mask[k-1]) phase = PHASE_W'(k - 1);
    return phase;
  endfunction

  // Previous cycle's commands, as vt_tcheck sees them
  logic prev_long7;
  logic [NUM_RANKS-1:0] pd_now;
  logic [NUM_RANKS-1:0] sr_now;

  always_comb begin
    prev_long7 = (row_cmd.valid && row_cmd_is_long(row_cmd.cmd) && row_cmd.phase == PHASE_W'(PHASES - 1))
        || (col_cmd.valid && col_cmd.phase == PHASE_W'(PHASES - 1));
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      automatic logic here = row_cmd.valid && row_cmd.rank == RANK_W'(r);
      pd_now[r] = here ? pd_after(in_pd[r], row_cmd.cmd) : in_pd[r];
      sr_now[r] = here ? sr_after(in_sr[r], row_cmd.cmd) : in_sr[r];
    end
  end

  // Slot column commands at phase 2, clear of a slot ACT at phase 0
  localparam int unsigned FIXED_COL_PHASE = 2;
  localparam logic [PHASES-1:0] FIXED_COL_MASK = ~PHASES'((1 << FIXED_COL_PHASE) - 1);

  // Readiness this cycle
  logic row_ok;
  logic col_ok;
  logic [PHASE_W-1:0] row_phase;
  logic [PHASE_W-1:0] col_phase;
  logic [PHASES-1:0] row_mask;
  logic [PHASES-1:0] col_mask;

  always_comb begin
    automatic vt_held_t floor0 = '{late: 1'b0, phase: PHASE_W'(prev_long7)};
    automatic vt_held_t wait_row;
    automatic vt_held_t wait_col;
    automatic logic [TCK_W-1:0] rule_row;
    automatic logic [TCK_W-1:0] rule_col;
    automatic logic legal;
    automatic logic [PHASES-1:0] mask;
    automatic vt_class_e cls;
    automatic vt_rank_cmd_e kind;
    automatic logic row_same_rank = row_cmd.valid && row_cmd.rank == row_pick.rank;
    automatic logic col_same_rank = col_cmd.rank == row_pick.rank;
    automatic logic awake = !pd_now[row_pick.rank] && !sr_now[row_pick.rank];

    // Row winner
    cls = (row_pick.cmd == ROW_ACT) ? CLS_ACT : CLS_PRE;
    kind = rank_cmd_of_row(row_pick.cmd, row_pick.bank);
    if (row_is_bank_cmd(row_pick.cmd)) begin
      wait_row = bank_held[row_bank][cls];
      rule_row = row_same_rank ? row_rule_bank(
          t_short_q, rc_rrd_short_q, cls, row_cmd.cmd, row_cmd.bg == row_pick.bg,
          row_cmd.bg == row_pick.bg && row_cmd.bank == row_pick.bank, row_cmd.bank == row_pick.bank
      ) : '0;
      rule_col = col_cmd.valid ? col_rule_bank(
          t_short_q, cls, col_cmd.cmd, col_same_rank, col_cmd.bg == row_pick.bg,
          col_same_rank && col_cmd.bg == row_pick.bg && col_cmd.bank == row_pick.bank
      ) : '0;
      legal = awake;
    end else begin
      wait_row = rank_held[row_pick.rank][kind];
      rule_row = row_same_rank ? row_rule_rank(t_short_q, kind, row_cmd.cmd, row_cmd.bank) : '0;
      rule_col = col_cmd.valid ? col_rule_rank(t_short_q, kind, col_cmd.cmd, col_same_rank, col_cmd.bg == '0)
          : '0;
      legal = (kind == RK_PDX) ? pd_now[row_pick.rank] : (kind == RK_SRX) ? sr_now[row_pick.rank] : awake;
    end
    mask = allowed(wait_row) & allowed(short_wait(row_cmd.phase, rule_row))
        & allowed(short_wait(col_cmd.phase, rule_col)) & allowed(floor0);
    if (row_pick.cmd == ROW_ACT) begin
      mask = mask & allowed(faw_held[row_pick.rank][(row_same_rank && row_cmd.cmd == ROW_ACT) ? 0 : 1]);
    end
    row_ok = legal && (fixed_row ? mask[0] : mask[PHASES-1]);
    if (row_pick.cmd == ROW_ACT && block_act[row_pick.rank]) row_ok = 1'b0;
    row_mask = mask;
    row_phase = first(mask);

    // Column winner; MRR is a rank-level command
    row_same_rank = row_cmd.valid && row_cmd.rank == col_pick.rank;
    col_same_rank = col_cmd.rank == col_pick.rank;
    awake = !pd_now[col_pick.rank] && !sr_now[col_pick.rank];
    cls = (col_pick.cmd == COL_WR) ? CLS_WR : CLS_RD;
    if (col_pick.cmd != COL_MRR) begin
      wait_col = bank_held[col_bank][cls];
      rule_row = row_same_rank ? row_rule_bank(
          t_short_q, rc_rrd_short_q, cls, row_cmd.cmd, row_cmd.bg == col_pick.bg,
          row_cmd.bg == col_pick.bg && row_cmd.bank == col_pick.bank, row_cmd.bank == col_pick.bank
      ) : '0;
      rule_col = col_cmd.valid ? col_rule_bank(
          t_short_q, cls, col_cmd.cmd, col_same_rank, col_cmd.bg == col_pick.bg,
          col_same_rank && col_cmd.bg == col_pick.bg && col_cmd.bank == col_pick.bank
      ) : '0;
    end else begin
      wait_col = rank_held[col_pick.rank][RK_MRR];
      rule_row = row_same_rank ? row_rule_rank(t_short_q, RK_MRR, row_cmd.cmd, row_cmd.bank) : '0;
      rule_col = col_cmd.valid ? col_rule_rank(t_short_q, RK_MRR, col_cmd.cmd, col_same_rank, col_cmd.bg == '0)
          : '0;
    end
    mask = allowed(wait_col) & allowed(short_wait(row_cmd.phase, rule_row))
        & allowed(short_wait(col_cmd.phase, rule_col)) & allowed(floor0);
    if (fixed_col) mask = mask & FIXED_COL_MASK;
    col_ok = awake && mask[fixed_col ? FIXED_COL_PHASE : PHASES-1];
    col_mask = mask;
    col_phase = first(mask);
  end

  // Commands and phases
  vt_row_slot_t row_d;
  vt_col_slot_t col_d;
  logic row_go;
  logic col_go;

  // Same-cycle pair. The masks are thermometers, so a command lies wholly
  // after the other one when its mask is inside the other's mask shifted by
  // the other's length, and the earliest phase after it is the first bit of
  // the intersection.
  always_comb begin
    automatic logic row_first = row_pick.src != SRC_QUEUE && row_pick.src != SRC_IDLE;
    automatic logic [PHASES-1:0] after_col = col_mask << COL_LEN;
    automatic logic [PHASES-1:0] after_row = row_cmd_is_long(row_pick.cmd) ? row_mask << 2 : row_mask << 1;
    automatic logic [PHASES-1:0] row_late = row_mask & after_col;
    automatic logic [PHASES-1:0] col_late = col_mask & after_row;
    automatic logic apart = !(|(row_mask & ~after_col)) || !(|(col_mask & ~after_row));
    automatic logic same_rank = row_pick.rank == col_pick.rank;
    automatic logic clash = (same_rank && !row_is_bank_cmd(row_pick.cmd))
        || (row_pick.cmd == ROW_PRE && same_rank && row_pick.bg == col_pick.bg && row_pick.bank == col_pick.bank);

    row_go = row_pick.valid && row_entry_live && row_ok;
    // A column of a rank whose alert drain window ends before the next cycle
    // goes back to its queue like any other drop
    col_go = col_pick.valid && col_entry_live && col_ok && col_drive[col_pick.rank];

    row_d = '{
        valid: row_go,
        cmd: row_pick.cmd,
        rank: row_pick.rank,
        bg: row_pick.bg,
        bank: row_pick.bank,
        addr: (row_pick.cmd == ROW_ACT && row_pick.src == SRC_QUEUE) ? row_addr.row : row_pick.addr,
        phase: row_phase
    };
    col_d = '{
        valid: col_go,
        cmd: col_pick.cmd,
        rank: col_pick.rank,
        bg: col_pick.bg,
        bank: col_pick.bank,
        addr: (col_pick.src == SRC_QUEUE) ? COL_ADDR_W'(col_addr.col) : col_pick.addr,
        phase: col_phase
    };

    if (row_go && col_go && (clash || !apart)) begin
      if (!clash && !fixed_row && row_late[PHASES-1]) begin
        row_d.phase = first(row_late);
      end else if (!clash && !fixed_col && col_late[PHASES-1]) begin
        col_d.phase = first(col_late);
      end else if (row_first) begin
        col_d.valid = 1'b0;
      end else begin
        row_d.valid = 1'b0;
      end
    end
  end

  assign tc.row = row_d;
  assign tc.col = col_d;

  // Slot registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_cmd <= '0;
      col_cmd <= '0;
      slot_row <= '0;
      slot_col <= '0;
      col_push <= 1'b0;
      credit_cancel <= 1'b0;
      col_tag <= '0;
      act_valid <= 1'b0;
      act_port <= '0;
      act_rank <= '0;
      act_bg <= '0;
      act_bank <= '0;
    end else begin
      row_cmd <= row_d;
      col_cmd <= col_d;
      slot_row <= row_pick;
      slot_row.valid <= row_d.valid;
      slot_col <= col_pick;
      slot_col.valid <= col_d.valid;
      col_push <= col_d.valid && col_d.cmd != COL_WR;
      // A dropped read gives its credit back a cycle later, which keeps the
      // drop decision out of the credit sum
      credit_cancel <= col_pick.valid && col_pick.cmd != COL_WR && !col_d.valid;
      col_tag.kind <= (col_pick.src != SRC_QUEUE) ? RDTAG_MRR
          : !col_pick.from_wq ? RDTAG_PORT : wq_scrub[WQ_W'(col_pick.idx)] ? RDTAG_SCRUB : RDTAG_RMW;
      col_tag.port <= (col_pick.src == SRC_QUEUE) ? col_port : '0;
      // Port reads carry their reorder slot, read-modify-write reads their WQ index
      col_tag.tag <= (col_pick.src != SRC_QUEUE) ? '0
          : col_pick.from_wq ? TAG_W'(col_pick.idx) : rq_tag[RQ_W'(col_pick.idx)];
      col_tag.addr <= (col_pick.src == SRC_QUEUE) ? col_addr : '0;
      // A scrub's ACT belongs to no port unless a waiting read has promoted it
      act_valid <= row_d.valid && row_d.cmd == ROW_ACT && row_pick.src == SRC_QUEUE && row_paid;
      act_port <= row_payer;
      act_rank <= row_pick.rank;
      act_bg <= row_pick.bg;
      act_bank <= row_pick.bank;
    end
  end

endmodule
