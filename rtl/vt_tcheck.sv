// Inter-command timing of one subchannel at tCK resolution.
// Every rule is a down-counter holding the tCK still to wait, measured from the
// start of the current cycle; it falls by eight each cycle and an issued command
// raises it to phase + rule - 8. A command can go this cycle when the largest
// counter that applies to it is below eight, and that value is its earliest phase.
module vt_tcheck
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the timing set is used
    input vt_pkg::vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    vt_tcheck_if.tcheck tc
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam logic [TCK_W-1:0] CYCLE_TCK = TCK_W'(PHASES);

  typedef logic [TCK_W-1:0] tck_t;

  // The refresh intervals belong to the refresh owner
  // verilator lint_off UNUSEDSIGNAL
  vt_timing_t t;
  // verilator lint_on UNUSEDSIGNAL
  assign t = cfg.timing;

  // Counter step and command load
  function automatic tck_t fall(tck_t value);
    return (value > CYCLE_TCK) ? value - CYCLE_TCK : '0;
  endfunction

  function automatic tck_t load(logic [PHASE_W-1:0] phase, tck_t rule);
    logic [TCK_W:0] sum;
    sum = {1'b0, rule} + (TCK_W + 1)'(phase);
    return (sum > (TCK_W + 1)'(CYCLE_TCK)) ? tck_t'(sum - (TCK_W + 1)'(CYCLE_TCK)) : '0;
  endfunction

  function automatic tck_t max2(tck_t a, tck_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [LOOK_W-1:0] lmax(logic [LOOK_W-1:0] a, logic [LOOK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // State
  tck_t [BANKS-1:0] act_q, act_d;
  tck_t [BANKS-1:0] pre_q, pre_d;
  tck_t [BANKS-1:0] col_q, col_d;
  tck_t [NUM_RANKS-1:0][BANK_GROUPS-1:0] rrd_q, rrd_d;
  tck_t [NUM_RANKS-1:0][BANK_GROUPS-1:0] rd_q, rd_d;
  tck_t [NUM_RANKS-1:0][BANK_GROUPS-1:0] wr_q, wr_d;
  tck_t [NUM_RANKS-1:0][FAW_ACTS-1:0] faw_q, faw_d;
  tck_t [NUM_RANKS-1:0] prea_q, prea_d;
  tck_t [NUM_RANKS-1:0] base_q, base_d;
  tck_t [NUM_RANKS-1:0] mrd_q, mrd_d;
  tck_t [NUM_RANKS-1:0] mrw_q, mrw_d;
  tck_t [NUM_RANKS-1:0] rp_any_q, rp_any_d;
  tck_t [NUM_RANKS-1:0][BANK_IDX-1:0] rp_idx_q, rp_idx_d;
  tck_t [NUM_RANKS-1:0] refsb_q, refsb_d;
  tck_t [NUM_RANKS-1:0] pd_q, pd_d;
  tck_t [NUM_RANKS-1:0] csr_q, csr_d;
  tck_t [NUM_RANKS-1:0] rank_col_q, rank_col_d;
  tck_t rtw_q, rtw_d;
  logic [NUM_RANKS-1:0] in_pd_q, in_pd_d;
  logic [NUM_RANKS-1:0] in_sr_q, in_sr_d;
  logic busy0_q, busy0_d;

  // Issued commands
  vt_row_slot_t row;
  vt_col_slot_t col;
  logic row_act, row_pre, row_preab, row_refab, row_refsb, row_rfmab, row_mrw;
  logic row_pde, row_pdx, row_sre, row_srx;
  logic col_rd, col_wr, col_mrr;

  assign row = tc.row;
  assign col = tc.col;
  assign row_act = row.valid && row.cmd == ROW_ACT;
  assign row_pre = row.valid && row.cmd == ROW_PRE;
  assign row_preab = row.valid && row.cmd == ROW_PREAB;
  assign row_refab = row.valid && row.cmd == ROW_REFAB;
  assign row_refsb = row.valid && row.cmd == ROW_REFSB;
  assign row_rfmab = row.valid && row.cmd == ROW_RFMAB;
  assign row_mrw = row.valid && row.cmd == ROW_MRW;
  assign row_pde = row.valid && row.cmd == ROW_PDE;
  assign row_pdx = row.valid && row.cmd == ROW_PDX;
  assign row_sre = row.valid && row.cmd == ROW_SRE;
  assign row_srx = row.valid && row.cmd == ROW_SRX;
  assign col_rd = col.valid && col.cmd == COL_RD;
  assign col_wr = col.valid && col.cmd == COL_WR;
  assign col_mrr = col.valid && col.cmd == COL_MRR;

  // Next state
  always_comb begin
    logic rank_row;
    logic rank_col;
    logic bank_row;
    logic bank_col;
    int unsigned b;

    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_row = row.rank == RANK_W'(r);
      rank_col = col.rank == RANK_W'(r);

      // Bank rules
      for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
        for (int unsigned k = 0; k < BANK_IDX; k++) begin
          b = r * BANKS_PER_RANK + g * BANK_IDX + k;
          bank_row = rank_row && row.bg == BG_W'(g) && row.bank == BA_W'(k);
          bank_col = rank_col && col.bg == BG_W'(g) && col.bank == BA_W'(k);
          act_d[b] = fall(act_q[b]);
          pre_d[b] = fall(pre_q[b]);
          col_d[b] = fall(col_q[b]);
          if (row_act && bank_row) begin
            act_d[b] = max2(act_d[b], load(row.phase, t.t_rc));
            pre_d[b] = max2(pre_d[b], load(row.phase, t.t_ras));
            col_d[b] = max2(col_d[b], load(row.phase, t.t_rcd));
          end
          if ((row_pre && bank_row) || (row_preab && rank_row)) begin
            act_d[b] = max2(act_d[b], load(row.phase, t.t_rp));
          end
          if (row_refsb && rank_row && row.bank == BA_W'(k)) begin
            act_d[b] = max2(act_d[b], load(row.phase, t.t_rfcsb));
          end
          if (col_rd && bank_col) pre_d[b] = max2(pre_d[b], load(col.phase, t.t_rtp));
          if (col_wr && bank_col) pre_d[b] = max2(pre_d[b], load(col.phase, t.t_wrp));
        end
      end

      // Bank-group rules
      for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
        rrd_d[r][g] = fall(rrd_q[r][g]);
        rd_d[r][g]  = fall(rd_q[r][g]);
        wr_d[r][g]  = fall(wr_q[r][g]);
        if (row_act && rank_row) begin
          rrd_d[r][g] =
              max2(rrd_d[r][g], load(row.phase, (row.bg == BG_W'(g)) ? t.t_rrd_l : t.t_rrd_s));
        end
        if ((col_rd || col_mrr) && rank_col) begin
          rd_d[r][g] =
              max2(rd_d[r][g], load(col.phase, (col.bg == BG_W'(g)) ? t.t_ccd_l_rd : t.t_ccd_s_rd));
        end
        if (col_wr && rank_col) begin
          rd_d[r][g] =
              max2(rd_d[r][g], load(col.phase, (col.bg == BG_W'(g)) ? t.t_wtr_l : t.t_wtr_s));
          wr_d[r][g] =
              max2(wr_d[r][g], load(col.phase, (col.bg == BG_W'(g)) ? t.t_ccd_l_wr : t.t_ccd_s_wr));
        end
      end

      // Four-ACT window, most recent first
      for (int unsigned j = 0; j < FAW_ACTS; j++) faw_d[r][j] = fall(faw_q[r][j]);
      if (row_act && rank_row) begin
        faw_d[r][0] = load(row.phase, t.t_faw);
        for (int unsigned j = 1; j < FAW_ACTS; j++) faw_d[r][j] = fall(faw_q[r][j-1]);
      end

      // Rank rules
      prea_d[r] = fall(prea_q[r]);
      if (row_act && rank_row) prea_d[r] = max2(prea_d[r], load(row.phase, t.t_ras));
      if (col_rd && rank_col) prea_d[r] = max2(prea_d[r], load(col.phase, t.t_rtp));
      if (col_wr && rank_col) prea_d[r] = max2(prea_d[r], load(col.phase, t.t_wrp));

      base_d[r] = fall(base_q[r]);
      if (row_refab && rank_row) base_d[r] = max2(base_d[r], load(row.phase, t.t_rfc));
      if (row_rfmab && rank_row) base_d[r] = max2(base_d[r], load(row.phase, t.t_rfm));
      if (row_pdx && rank_row) base_d[r] = max2(base_d[r], load(row.phase, t.t_xp));
      if (row_srx && rank_row) base_d[r] = max2(base_d[r], load(row.phase, t.t_xs));

      mrd_d[r] = fall(mrd_q[r]);
      mrw_d[r] = fall(mrw_q[r]);
      if (row_mrw && rank_row) begin
        mrd_d[r] = max2(mrd_d[r], load(row.phase, t.t_mrd));
        mrw_d[r] = max2(mrw_d[r], load(row.phase, t.t_mrw));
      end

      rp_any_d[r] = fall(rp_any_q[r]);
      if ((row_pre || row_preab) && rank_row)
        rp_any_d[r] = max2(rp_any_d[r], load(row.phase, t.t_rp));
      for (int unsigned k = 0; k < BANK_IDX; k++) begin
        rp_idx_d[r][k] = fall(rp_idx_q[r][k]);
        if (((row_pre && row.bank == BA_W'(k)) || row_preab) && rank_row) begin
          rp_idx_d[r][k] = max2(rp_idx_d[r][k], load(row.phase, t.t_rp));
        end
      end

      refsb_d[r] = fall(refsb_q[r]);
      if (row_refsb && rank_row) refsb_d[r] = max2(refsb_d[r], load(row.phase, t.t_rfcsb));
      pd_d[r] = fall(pd_q[r]);
      if (row_pde && rank_row) pd_d[r] = max2(pd_d[r], load(row.phase, t.t_pd));
      csr_d[r] = fall(csr_q[r]);
      if (row_sre && rank_row) csr_d[r] = max2(csr_d[r], load(row.phase, t.t_csr));

      rank_col_d[r] = fall(rank_col_q[r]);
      if (col.valid && !rank_col) rank_col_d[r] = max2(rank_col_d[r], load(col.phase, t.t_rank));

      // Power states
      in_pd_d[r] = in_pd_q[r];
      in_sr_d[r] = in_sr_q[r];
      if (row_pde && rank_row) in_pd_d[r] = 1'b1;
      if (row_pdx && rank_row) in_pd_d[r] = 1'b0;
      if (row_sre && rank_row) in_sr_d[r] = 1'b1;
      if (row_srx && rank_row) in_sr_d[r] = 1'b0;
    end

    rtw_d = fall(rtw_q);
    if (col_rd || col_mrr) rtw_d = max2(rtw_d, load(col.phase, t.t_rtw));

    // A two-tCK command at phase 7 spills into phase 0
    busy0_d = (row.valid && row_cmd_is_long(row.cmd) && row.phase == PHASE_W'(PHASES - 1)) ||
        (col.valid && col.phase == PHASE_W'(PHASES - 1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_q <= '0;
      pre_q <= '0;
      col_q <= '0;
      rrd_q <= '0;
      rd_q <= '0;
      wr_q <= '0;
      faw_q <= '0;
      prea_q <= '0;
      base_q <= '0;
      mrd_q <= '0;
      mrw_q <= '0;
      rp_any_q <= '0;
      rp_idx_q <= '0;
      refsb_q <= '0;
      pd_q <= '0;
      csr_q <= '0;
      rank_col_q <= '0;
      rtw_q <= '0;
      in_pd_q <= '0;
      in_sr_q <= '0;
      busy0_q <= 1'b0;
    end else begin
      act_q <= act_d;
      pre_q <= pre_d;
      col_q <= col_d;
      rrd_q <= rrd_d;
      rd_q <= rd_d;
      wr_q <= wr_d;
      faw_q <= faw_d;
      prea_q <= prea_d;
      base_q <= base_d;
      mrd_q <= mrd_d;
      mrw_q <= mrw_d;
      rp_any_q <= rp_any_d;
      rp_idx_q <= rp_idx_d;
      refsb_q <= refsb_d;
      pd_q <= pd_d;
      csr_q <= csr_d;
      rank_col_q <= rank_col_d;
      rtw_q <= rtw_d;
      in_pd_q <= in_pd_d;
      in_sr_q <= in_sr_d;
      busy0_q <= busy0_d;
    end
  end

  // Readiness. Values saturate before the max to keep the compare narrow.
  logic [LOOK_W-1:0] floor0;
  assign floor0 = LOOK_W'(busy0_q);

  function automatic logic [LOOK_W-1:0] gate(logic [LOOK_W-1:0] rem, logic legal);
    return legal ? rem : LOOK_MAX;
  endfunction

  always_comb begin
    logic [LOOK_W-1:0] any_rem;
    logic [LOOK_W-1:0] mr_rem;
    logic [LOOK_W-1:0] rank_col_rem;
    logic [LOOK_W-1:0] rem;
    logic awake;
    int unsigned b;

    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      any_rem = lmax(lmax(look(base_q[r]), look(mrd_q[r])), floor0);
      mr_rem = lmax(lmax(look(base_q[r]), look(mrw_q[r])), floor0);
      rank_col_rem = look(rank_col_q[r]);
      awake = !in_pd_q[r] && !in_sr_q[r];

      for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
        for (int unsigned k = 0; k < BANK_IDX; k++) begin
          b = r * BANKS_PER_RANK + g * BANK_IDX + k;
          rem = lmax(lmax(look(act_q[b]), look(rrd_q[r][g])),
                     lmax(look(faw_q[r][FAW_ACTS-1]), any_rem));
          tc.act_rem[b] = gate(rem, awake);
          tc.pre_rem[b] = gate(lmax(look(pre_q[b]), any_rem), awake);
          rem = lmax(lmax(look(col_q[b]), look(rd_q[r][g])), lmax(rank_col_rem, any_rem));
          tc.rd_rem[b] = gate(rem, awake);
          rem = lmax(lmax(look(col_q[b]), look(wr_q[r][g])),
                     lmax(lmax(rank_col_rem, look(rtw_q)), any_rem));
          tc.wr_rem[b] = gate(rem, awake);
        end
      end

      tc.rank_rem[r][RK_PREAB] = gate(lmax(look(prea_q[r]), any_rem), awake);
      tc.rank_rem[r][RK_REFAB] = gate(lmax(look(rp_any_q[r]), any_rem), awake);
      for (int unsigned k = 0; k < BANK_IDX; k++) begin
        tc.rank_rem[r][refsb_cmd(BA_W'(k))] =
            gate(lmax(lmax(look(rp_idx_q[r][k]), look(refsb_q[r])), any_rem), awake);
      end
      tc.rank_rem[r][RK_RFMAB] = gate(lmax(look(rp_any_q[r]), any_rem), awake);
      tc.rank_rem[r][RK_MRW]   = gate(lmax(mr_rem, look(rp_any_q[r])), awake);
      tc.rank_rem[r][RK_MRR]   = gate(lmax(lmax(mr_rem, look(rd_q[r][0])), rank_col_rem), awake);
      tc.rank_rem[r][RK_PDE]   = gate(lmax(look(rp_any_q[r]), any_rem), awake);
      tc.rank_rem[r][RK_PDX]   = gate(lmax(any_rem, look(pd_q[r])), in_pd_q[r]);
      tc.rank_rem[r][RK_SRE]   = gate(lmax(look(rp_any_q[r]), any_rem), awake);
      tc.rank_rem[r][RK_SRX]   = gate(lmax(any_rem, look(csr_q[r])), in_sr_q[r]);

      for (int unsigned j = 0; j < FAW_ACTS; j++) tc.faw_rem[r][j] = look(faw_q[r][j]);
    end
  end

  // Can go this cycle, earliest phase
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

  assign tc.busy0 = busy0_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      tc.rank_timer[r] = base_q[r] != '0 || mrd_q[r] != '0 || refsb_q[r] != '0;
    end
  end
  assign tc.pair_ok = pair_legal(row, col);

endmodule
