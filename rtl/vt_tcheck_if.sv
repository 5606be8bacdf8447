// Timing checker: commands issued this cycle in, per-bank and per-rank readiness out
interface vt_tcheck_if
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;

  // Commands issued this cycle, phases final
  vt_row_slot_t                                            row;
  vt_col_slot_t                                            col;

  // Per bank, index rank*32 + {bg, bank}: tCK from the start of this cycle
  // until the command may go (saturating), can go this cycle, earliest phase
  logic         [    BANKS-1:0][  LOOK_W-1:0]              act_rem;
  logic         [    BANKS-1:0][  LOOK_W-1:0]              pre_rem;
  logic         [    BANKS-1:0][  LOOK_W-1:0]              rd_rem;
  logic         [    BANKS-1:0][  LOOK_W-1:0]              wr_rem;
  logic         [    BANKS-1:0]                            act_ok;
  logic         [    BANKS-1:0]                            pre_ok;
  logic         [    BANKS-1:0]                            rd_ok;
  logic         [    BANKS-1:0]                            wr_ok;
  logic         [    BANKS-1:0][ PHASE_W-1:0]              act_phase;
  logic         [    BANKS-1:0][ PHASE_W-1:0]              pre_phase;
  logic         [    BANKS-1:0][ PHASE_W-1:0]              rd_phase;
  logic         [    BANKS-1:0][ PHASE_W-1:0]              wr_phase;

  // Per rank and rank-level command (vt_rank_cmd_e)
  logic         [NUM_RANKS-1:0][ RK_CMDS-1:0][ LOOK_W-1:0] rank_rem;
  logic         [NUM_RANKS-1:0][ RK_CMDS-1:0]              rank_ok;
  logic         [NUM_RANKS-1:0][ RK_CMDS-1:0][PHASE_W-1:0] rank_phase;

  // tFAW window per rank, most recent ACT first: an ACT that follows k more
  // ACTs to the rank must wait for faw_rem[rank][FAW_ACTS-1-k]
  logic         [NUM_RANKS-1:0][FAW_ACTS-1:0][ LOOK_W-1:0] faw_rem;

  // A rank-wide wait (tRFC, tRFCsb, tRFM, tXP, tXS, tMRD) is running
  logic         [NUM_RANKS-1:0]                            rank_timer;

  // verilator lint_off UNUSEDSIGNAL
  // The phases above already allow for busy0; both are for monitors
  // Phase 0 taken by a two-tCK command at phase 7 of the previous cycle
  logic                                                    busy0;

  // The issued pair passes the same-cycle rules
  logic                                                    pair_ok;
  // verilator lint_on UNUSEDSIGNAL

  modport sched(
      output row, col,
      input act_rem, pre_rem, rd_rem, wr_rem, act_ok, pre_ok, rd_ok, wr_ok,
      input act_phase, pre_phase, rd_phase, wr_phase, rank_rem, rank_ok, rank_phase, faw_rem, rank_timer, busy0, pair_ok
  );

  modport tcheck(
      input row, col,
      output act_rem, pre_rem, rd_rem, wr_rem, act_ok, pre_ok, rd_ok, wr_ok,
      output act_phase, pre_phase, rd_phase, wr_phase, rank_rem, rank_ok, rank_phase, faw_rem, rank_timer, busy0, pair_ok
  );

  modport sched_maint(input act_rem, pre_rem, rank_rem);

  modport mon(
      input row, col, act_rem, pre_rem, rd_rem, wr_rem, act_ok, pre_ok, rd_ok, wr_ok,
      input act_phase, pre_phase, rd_phase, wr_phase, rank_rem, rank_ok, rank_phase, faw_rem, rank_timer, busy0, pair_ok
  );

endinterface
