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
    case (cmd)
      ROW_PREAB: return RK_PREAB;
      ROW_REFAB: return RK_REFAB;
      ROW_REFSB: return refsb_cmd(bank);
      ROW_RFMAB: return RK_RFMAB;
      ROW_MRW:   return RK_MRW;
      ROW_PDE:   return RK_PDE;
      ROW_PDX:   return RK_PDX;
      ROW_SRE:   return RK_SRE;
      default:   return RK_SRX;
    endcase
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
    if (!row.valid || !col.valid) return 1'b1;
    row_start = {1'b0, row.phase};
    col_start = {1'b0, col.phase};
    overlap   = (row_start < col_start + COL_LEN) && (col_start < row_start + row_len(row.cmd));
    same_bank = row.rank == col.rank && row.bg == col.bg && row.bank == col.bank;
    if (overlap) return 1'b0;
    if (row.rank == col.rank && !row_is_bank_cmd(row.cmd)) return 1'b0;
    if (row.cmd == ROW_PRE && same_bank) return 1'b0;
    return 1'b1;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Saturate a tCK count into the look-ahead width
  function automatic logic [LOOK_W-1:0] look(logic [TCK_W-1:0] value);
    return (value >= TCK_W'(LOOK_MAX)) ? LOOK_MAX : value[LOOK_W-1:0];
  endfunction

endpackage
