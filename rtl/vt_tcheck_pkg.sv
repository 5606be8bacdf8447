// Timing checker constants and the command-pair rules shared with the scheduler
package vt_tcheck_pkg;
  import vt_pkg::*;

  // Look-ahead of the remaining time, in tCK, saturating
  localparam int unsigned LOOK_W = 6;
  localparam logic [LOOK_W-1:0] LOOK_MAX = '1;

  // Rank-level commands reported by the checker
  typedef enum logic [3:0] {
    RK_PREAB = 4'd0,
    RK_REFAB = 4'd1,
    RK_REFSB0 = 4'd2,
    RK_REFSB1 = 4'd3,
    RK_REFSB2 = 4'd4,
    RK_REFSB3 = 4'd5,
    RK_RFMAB = 4'd6,
    RK_MRW = 4'd7,
    RK_MRR = 4'd8,
    RK_PDE = 4'd9,
    RK_PDX = 4'd10,
    RK_SRE = 4'd11,
    RK_SRX = 4'd12
  } vt_rank_cmd_e;

  localparam int unsigned RK_CMDS = 13;
  localparam int unsigned FAW_ACTS = 4;
  localparam int unsigned BANK_IDX = 1 << BA_W;

  function automatic vt_rank_cmd_e refsb_cmd(logic [BA_W-1:0] bank);
    return vt_rank_cmd_e'(RK_REFSB0 + {2'b00, bank});
  endfunction

  // Rank-level slot of a row command (ACT and PRE are per bank)
  function automatic vt_rank_cmd_e rank_cmd_of_row(vt_row_cmd_e cmd, logic [BA_W-1:0] bank);
    vt_rank_cmd_e kind;
    case (cmd)
      ROW_PREAB: kind = RK_PREAB;
      ROW_REFAB: kind = RK_REFAB;
      ROW_REFSB: kind = refsb_cmd(bank);
      ROW_RFMAB: kind = RK_RFMAB;
      ROW_MRW:   kind = RK_MRW;
      ROW_PDE:   kind = RK_PDE;
      ROW_PDX:   kind = RK_PDX;
      ROW_SRE:   kind = RK_SRE;
      default:   kind = RK_SRX;
    endcase
    return kind;
  endfunction

  function automatic logic row_is_bank_cmd(vt_row_cmd_e cmd);
    return cmd == ROW_ACT || cmd == ROW_PRE;
  endfunction

  // CA bus use of one command: phases [phase, phase + length)
  function automatic logic [PHASE_W:0] row_len(vt_row_cmd_e cmd);
    return row_cmd_is_long(cmd) ? 2 : 1;
  endfunction

  localparam logic [PHASE_W:0] COL_LEN = 2;

  // Same-cycle pair: the CA intervals are disjoint, a column command never
  // targets the bank the row command closes, and no column command shares a
  // cycle with a rank-level row command to its rank.
  // verilator lint_off UNUSEDSIGNAL
  // Only the command, bank and phase fields matter here
  function automatic logic pair_legal(vt_row_slot_t row, vt_col_slot_t col);
    logic [PHASE_W:0] row_start;
    logic [PHASE_W:0] col_start;
    logic overlap;
    logic same_bank;
    logic legal;
    row_start = {1'b0, row.phase};
    col_start = {1'b0, col.phase};
    overlap   = (row_start < col_start + COL_LEN) && (col_start < row_start + row_len(row.cmd));
    same_bank = row.rank == col.rank && row.bg == col.bg && row.bank == col.bank;
    if (!row.valid || !col.valid) begin
      legal = 1'b1;
    end else if (overlap) begin
      legal = 1'b0;
    end else if (row.rank == col.rank && !row_is_bank_cmd(row.cmd)) begin
      legal = 1'b0;
    end else if (row.cmd == ROW_PRE && same_bank) begin
      legal = 1'b0;
    end else begin
      legal = 1'b1;
    end
    return legal;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Saturate a tCK count into the look-ahead width
  function automatic logic [LOOK_W-1:0] look(logic [TCK_W-1:0] value);
    return (value >= TCK_W'(LOOK_MAX)) ? LOOK_MAX : value[LOOK_W-1:0];
  endfunction

  // Command classes of one bank
  typedef enum logic [1:0] {
    CLS_ACT = 2'd0,
    CLS_PRE = 2'd1,
    CLS_RD  = 2'd2,
    CLS_WR  = 2'd3
  } vt_class_e;

  localparam int unsigned CLASSES = 4;

  // Remaining time within this cycle: late (eight or more), else the phase
  typedef struct packed {
    logic               late;
    logic [PHASE_W-1:0] phase;
  } vt_held_t;

  function automatic vt_held_t held_of(logic [TCK_W-1:0] value);
    return '{late: value >= TCK_W'(PHASES), phase: value[PHASE_W-1:0]};
  endfunction

  // Load of a rule set by a command at this phase, from the start of the
  // cycle `ahead` cycles after the command's own
  function automatic logic [TCK_W-1:0] load_at(logic [PHASE_W-1:0] phase, logic [TCK_W-1:0] rule,
                                               int unsigned ahead);
    logic [TCK_W:0] sum;
    sum = {1'b0, rule} + (TCK_W + 1)'(phase);
    return (sum > (TCK_W + 1)'(ahead * PHASES)) ? TCK_W'(sum - (TCK_W + 1)'(ahead * PHASES)) : '0;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Each rule reads a few fields of the timing set

  // Power-down and self-refresh state after a row command to the rank
  function automatic logic pd_after(logic pd, vt_row_cmd_e cmd);
    logic state;
    case (cmd)
      ROW_PDE: state = 1'b1;
      ROW_PDX: state = 1'b0;
      default: state = pd;
    endcase
    return state;
  endfunction

  function automatic logic sr_after(logic sr, vt_row_cmd_e cmd);
    logic state;
    case (cmd)
      ROW_SRE: state = 1'b1;
      ROW_SRX: state = 1'b0;
      default: state = sr;
    endcase
    return state;
  endfunction

  // Column-to-column rule; MRR counts as a read to bank group 0
  function automatic logic [TCK_W-1:0] col_gap_rule(vt_timing_t t, logic prev_write, logic write,
                                                    logic same_rank, logic same_bg);
    logic [TCK_W-1:0] gap;
    gap = '0;
    if (!same_rank) begin
      gap = t.t_rank;
      if (!prev_write && write && t.t_rtw > gap) gap = t.t_rtw;
    end else if (!prev_write && !write) begin
      gap = same_bg ? t.t_ccd_l_rd : t.t_ccd_s_rd;
    end else if (prev_write && write) begin
      gap = same_bg ? t.t_ccd_l_wr : t.t_ccd_s_wr;
    end else if (prev_write) begin
      gap = same_bg ? t.t_wtr_l : t.t_wtr_s;
    end else begin
      gap = t.t_rtw;
    end
    return gap;
  endfunction

  // Rules a row command sets for every command of its rank
  function automatic logic [TCK_W-1:0] rank_any(vt_timing_t t, vt_row_cmd_e cmd, logic with_mrd);
    logic [TCK_W-1:0] rule;
    case (cmd)
      ROW_REFAB: rule = t.t_rfc;
      ROW_RFMAB: rule = t.t_rfm;
      ROW_PDX:   rule = t.t_xp;
      ROW_SRX:   rule = t.t_xs;
      ROW_MRW:   rule = with_mrd ? t.t_mrd : '0;
      default:   rule = '0;
    endcase
    return rule;
  endfunction

  // Row command to a bank command of the same rank; rc_rrd is the larger of
  // tRC and tRRD_L
  function automatic logic [TCK_W-1:0] row_rule_bank(vt_timing_t t, logic [TCK_W-1:0] rc_rrd,
                                                     vt_class_e cls, vt_row_cmd_e cmd, logic same_bg,
                                                     logic same_bank, logic same_idx);
    logic [TCK_W-1:0] rule;
    case (cmd)
      ROW_ACT: begin
        case (cls)
          CLS_ACT: rule = same_bank ? rc_rrd : same_bg ? t.t_rrd_l : t.t_rrd_s;
          CLS_PRE: rule = same_bank ? t.t_ras : '0;
          default: rule = same_bank ? t.t_rcd : '0;
        endcase
      end
      ROW_PRE:   rule = (cls == CLS_ACT && same_bank) ? t.t_rp : '0;
      ROW_PREAB: rule = (cls == CLS_ACT) ? t.t_rp : '0;
      ROW_REFSB: rule = (cls == CLS_ACT && same_idx) ? t.t_rfcsb : '0;
      default:   rule = rank_any(t, cmd, 1'b1);
    endcase
    return rule;
  endfunction

  // Column command to a bank command
  function automatic logic [TCK_W-1:0] col_rule_bank(vt_timing_t t, vt_class_e cls, vt_col_cmd_e cmd,
                                                     logic same_rank, logic same_bg, logic same_bank);
    logic [TCK_W-1:0] rule;
    case (cls)
      CLS_RD:  rule = col_gap_rule(t, cmd == COL_WR, 1'b0, same_rank, same_bg);
      CLS_WR:  rule = col_gap_rule(t, cmd == COL_WR, 1'b1, same_rank, same_bg);
      CLS_PRE: rule = !same_bank ? '0 : (cmd == COL_RD) ? t.t_rtp : (cmd == COL_WR) ? t.t_wrp : '0;
      default: rule = '0;
    endcase
    return rule;
  endfunction

  // Row command to a rank-level command of the same rank
  function automatic logic [TCK_W-1:0] row_rule_rank(vt_timing_t t, vt_rank_cmd_e kind, vt_row_cmd_e cmd,
                                                     logic [BA_W-1:0] bank);
    logic pre_any;
    logic [TCK_W-1:0] rule;
    pre_any = cmd == ROW_PRE || cmd == ROW_PREAB;
    case (kind)
      RK_PREAB: rule = (cmd == ROW_ACT) ? t.t_ras : rank_any(t, cmd, 1'b1);
      RK_REFAB, RK_RFMAB, RK_PDE, RK_SRE: rule = pre_any ? t.t_rp : rank_any(t, cmd, 1'b1);
      RK_REFSB0, RK_REFSB1, RK_REFSB2, RK_REFSB3: begin
        if (cmd == ROW_PREAB || (cmd == ROW_PRE && refsb_cmd(bank) == kind)) begin
          rule = t.t_rp;
        end else if (cmd == ROW_REFSB) begin
          rule = t.t_rfcsb;
        end else begin
          rule = rank_any(t, cmd, 1'b1);
        end
      end
      RK_MRW: rule = pre_any ? t.t_rp : (cmd == ROW_MRW) ? t.t_mrw : rank_any(t, cmd, 1'b0);
      RK_MRR: rule = (cmd == ROW_MRW) ? t.t_mrw : rank_any(t, cmd, 1'b0);
      RK_PDX: rule = (cmd == ROW_PDE) ? t.t_pd : rank_any(t, cmd, 1'b1);
      RK_SRX: rule = (cmd == ROW_SRE) ? t.t_csr : rank_any(t, cmd, 1'b1);
      default: rule = '0;
    endcase
    return rule;
  endfunction

  // Column command to a rank-level command
  function automatic logic [TCK_W-1:0] col_rule_rank(vt_timing_t t, vt_rank_cmd_e kind, vt_col_cmd_e cmd,
                                                     logic same_rank, logic bg_zero);
    logic [TCK_W-1:0] rule;
    case (kind)
      RK_PREAB: rule = !same_rank ? '0 : (cmd == COL_RD) ? t.t_rtp : (cmd == COL_WR) ? t.t_wrp : '0;
      RK_MRR:   rule = col_gap_rule(t, cmd == COL_WR, 1'b0, same_rank, bg_zero);
      default:  rule = '0;
    endcase
    return rule;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Timing set with every rule cut to a cap. A rule at the cap or above
  // holds the next command past the look-ahead that the cap is chosen for,
  // so the cut copy decides the same and needs narrow adders only.
  function automatic vt_timing_t capped_rules(vt_timing_t t, logic [TCK_W-1:0] cap);
    vt_timing_t s;
    s = t;
    s.t_rcd = (t.t_rcd > cap) ? cap : t.t_rcd;
    s.t_rp = (t.t_rp > cap) ? cap : t.t_rp;
    s.t_ras = (t.t_ras > cap) ? cap : t.t_ras;
    s.t_rc = (t.t_rc > cap) ? cap : t.t_rc;
    s.t_rtp = (t.t_rtp > cap) ? cap : t.t_rtp;
    s.t_wrp = (t.t_wrp > cap) ? cap : t.t_wrp;
    s.t_rrd_s = (t.t_rrd_s > cap) ? cap : t.t_rrd_s;
    s.t_rrd_l = (t.t_rrd_l > cap) ? cap : t.t_rrd_l;
    s.t_faw = (t.t_faw > cap) ? cap : t.t_faw;
    s.t_ccd_s_rd = (t.t_ccd_s_rd > cap) ? cap : t.t_ccd_s_rd;
    s.t_ccd_l_rd = (t.t_ccd_l_rd > cap) ? cap : t.t_ccd_l_rd;
    s.t_ccd_s_wr = (t.t_ccd_s_wr > cap) ? cap : t.t_ccd_s_wr;
    s.t_ccd_l_wr = (t.t_ccd_l_wr > cap) ? cap : t.t_ccd_l_wr;
    s.t_wtr_s = (t.t_wtr_s > cap) ? cap : t.t_wtr_s;
    s.t_wtr_l = (t.t_wtr_l > cap) ? cap : t.t_wtr_l;
    s.t_rtw = (t.t_rtw > cap) ? cap : t.t_rtw;
    s.t_rank = (t.t_rank > cap) ? cap : t.t_rank;
    s.t_rfc = (t.t_rfc > cap) ? cap : t.t_rfc;
    s.t_rfcsb = (t.t_rfcsb > cap) ? cap : t.t_rfcsb;
    s.t_rfm = (t.t_rfm > cap) ? cap : t.t_rfm;
    s.t_xp = (t.t_xp > cap) ? cap : t.t_xp;
    s.t_xs = (t.t_xs > cap) ? cap : t.t_xs;
    s.t_mrw = (t.t_mrw > cap) ? cap : t.t_mrw;
    s.t_mrd = (t.t_mrd > cap) ? cap : t.t_mrd;
    s.t_pd = (t.t_pd > cap) ? cap : t.t_pd;
    s.t_csr = (t.t_csr > cap) ? cap : t.t_csr;
    s.t_refi_cyc = '0;
    s.t_refisb_cyc = '0;
    return s;
  endfunction

  // The larger of tRC and tRRD_L, which an ACT sets for the same bank at
  // once, cut to a cap
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [TCK_W-1:0] rc_rrd_rule(vt_timing_t t, logic [TCK_W-1:0] cap);
    logic [TCK_W-1:0] rule;
    if (t.t_rc > t.t_rrd_l) begin
      rule = (t.t_rc > cap) ? cap : t.t_rc;
    end else begin
      rule = (t.t_rrd_l > cap) ? cap : t.t_rrd_l;
    end
    return rule;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Timing set of the register reset values. The timing registers and the
  // set's fields are both in order from T_RCD, and the last two are cycles.
  function automatic vt_timing_t timing_of_regs(vt_init_pkg::vt_timing_regs_t regs);
    vt_timing_t t;
    for (int unsigned k = 0; k < vt_init_pkg::TIMING_CYCLE_FIRST; k++) begin
      t[$bits(vt_timing_t)-TCK_W*(k+1)+:TCK_W] = regs[k][TCK_W-1:0];
    end
    t.t_refi_cyc = regs[vt_init_pkg::TIMING_CYCLE_FIRST][CYC_W-1:0];
    t.t_refisb_cyc = regs[vt_init_pkg::TIMING_CYCLE_FIRST+1][CYC_W-1:0];
    return t;
  endfunction

  localparam vt_timing_t TIMING_SET_RESET = timing_of_regs(vt_init_pkg::TIMING_RESET);

endpackage
