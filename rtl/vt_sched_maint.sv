// Maintenance side of scheduler stage 1: owner claims and the row and column
// candidates of the owners. Owners are taken by priority (ABO, urgent refresh,
// table, power, ordinary refresh), and the first action that can go two cycles
// ahead wins, so a waiting owner never holds the slot from a ready one.
// A catch-up REFsb (urgent, without a claim) closes only its bank index, and
// blocks ACTs of its rank only from when its own timing comes into view.
module vt_sched_maint
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           vt_maint_if.sched_maint                  maint,
           vt_tcheck_if.sched_maint                 tc,
    input  logic                    [NUM_RANKS-1:0] rank_closed,
    input  logic                    [    BANKS-1:0] bank_open,
    input  logic                    [NUM_RANKS-1:0] rank_row_busy,
    input  logic                    [    BANKS-1:0] bank_busy,
    input  logic                    [    BANKS-1:0] col_flight_bank,
    input  logic                    [    BANKS-1:0] close_req,
    input  logic                    [    BANKS-1:0] reserved,
    input  logic                    [    BANKS-1:0] reserved_next,
    input  logic                    [    BANKS-1:0] reserved_left,
    input  logic                    [    BANKS-1:0] lat_hit,
    input  logic                                    maint_row_flight,
    input  logic                                    maint_col_flight,
    output logic                    [NUM_RANKS-1:0] block_any,
    output logic                    [NUM_RANKS-1:0] col_mask,
    output vt_row_pick_t                            maint_row,
    output vt_col_pick_t                            maint_col,
    output vt_row_pick_t                            idle_row
);

  localparam int unsigned BI_W = $clog2(BANKS);
  localparam int unsigned OWNERS = 5;

  logic [NUM_RANKS-1:0] close_any;
  logic [NUM_RANKS-1:0] lat_any_q;
  localparam logic [LOOK_W-1:0] AHEAD2 = LOOK_W'(3 * PHASES - 1);

  typedef logic [BI_W-1:0] bank_idx_t;

  // Maintenance claims
  logic [NUM_RANKS-1:0] ref_close_eff;
  logic [NUM_RANKS-1:0] sb_catch;
  logic [NUM_RANKS-1:0] sb_close_q;
  logic [NUM_RANKS-1:0] sb_issued;
  vt_row_pick_t sb_pre;
  logic [NUM_RANKS-1:0] rank_reserved;
  logic [NUM_RANKS-1:0][BANK_IDX-1:0] idx_reserved;
  vt_maint_req_t [OWNERS-1:0] owner_req;
  logic [OWNERS-1:0][NUM_RANKS-1:0] owner_close;

  function automatic logic needs_closed(vt_row_cmd_e cmd);
    return cmd == ROW_REFAB || cmd == ROW_REFSB || cmd == ROW_RFMAB || cmd == ROW_MRW || cmd == ROW_SRE;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // A queued latency-class read holds an ordinary refresh off its bank
  function automatic logic refresh_held(vt_maint_req_t req, logic [NUM_RANKS-1:0] rank_res,
                                        logic [NUM_RANKS-1:0][BANK_IDX-1:0] idx_res);
    logic held;
    case (req.row_cmd)
      ROW_REFSB: held = idx_res[req.rank][req.bank];
      ROW_REFAB: held = rank_res[req.rank];
      default:   held = 1'b0;
    endcase
    return held;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Bank indices held by latency-class reads, for the refresh owner
  always_comb begin
    maint.lat_wait = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (reserved[b]) maint.lat_wait[b/BANKS_PER_RANK][b%BANK_IDX] = 1'b1;
    end
  end

  // Reserved banks, and banks whose holder left
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      maint.lat_bank[b/BANKS_PER_RANK][b%BANKS_PER_RANK] = reserved[b];
      maint.lat_left[b/BANKS_PER_RANK][b%BANKS_PER_RANK] = reserved_left[b];
    end
  end

  // Ranks holding latency-class reads
  // The flag is taken from the reservation's next state rather than reduced
  // from lat_wait, so the refresh owner sees it in the same cycle as lat_wait
  // and its soft-level gate starts at a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_any_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        lat_any_q[r] <= |reserved_next[r*BANKS_PER_RANK+:BANKS_PER_RANK];
      end
    end
  end

  assign maint.lat_any = lat_any_q;

  // Catch-up REFsb: the rank's ACTs stop once the REFsb's timer is in view, and
  // stay stopped until it issues or its request drops
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_catch
    assign sb_catch[r] = maint.ref_req.valid && maint.ref_urgent &&
        maint.ref_req.row_cmd == ROW_REFSB && maint.ref_req.rank == RANK_W'(r) && !maint.ref_close[r];
    assign sb_issued[r] = maint.row_issued.valid && maint.row_issued.cmd == ROW_REFSB &&
        maint.row_issued.rank == RANK_W'(r);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sb_close_q[r] <= 1'b0;
      end else begin
        sb_close_q[r] <= sb_catch[r] && !sb_issued[r] &&
            (sb_close_q[r] || tc.rank_rem[r][refsb_cmd(maint.ref_req.bank)] != LOOK_MAX);
      end
    end
  end

  always_comb begin
    rank_reserved = '0;
    idx_reserved  = '0;
    // Only a latency-class read that is a row hit holds an ordinary refresh off,
    // because a miss needs an ACT that the refresh owner may already block
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (lat_hit[b]) begin
        rank_reserved[b/BANKS_PER_RANK] = 1'b1;
        idx_reserved[b/BANKS_PER_RANK][b%BANK_IDX] = 1'b1;
      end
    end

    // Owners by priority: ABO, urgent refresh, table, power, ordinary refresh
    owner_req = '0;
    owner_close = '0;
    owner_req[0] = maint.abo_req;
    // The ABO claim closes its ranks once the column drain window is over
    owner_close[0] = maint.abo_close & {NUM_RANKS{!maint.abo_col_allow}};
    owner_req[2] = maint.tbl_req;
    owner_close[2] = maint.tbl_close;
    owner_req[3] = maint.pwr_req;
    owner_close[3] = maint.pwr_close;
    if (maint.ref_urgent) begin
      owner_req[1]   = maint.ref_req;
      owner_close[1] = maint.ref_close;
    end else begin
      owner_req[4]   = maint.ref_req;
      owner_close[4] = maint.ref_close & ~rank_reserved;
      if (maint.ref_req.valid && refresh_held(maint.ref_req, rank_reserved, idx_reserved))
        owner_req[4].valid = 1'b0;
    end
    ref_close_eff = owner_close[1] | owner_close[4];

    // A request without a claim (a postponed refresh) goes only once its rank is
    // closed; the scheduler never closes a rank for it
    close_any = maint.abo_close | ref_close_eff | maint.tbl_close | maint.pwr_close;
    block_any = maint.abo_block_act | maint.ref_block_act | maint.tbl_block_act | maint.pwr_block_act | close_any
        | sb_close_q;
    col_mask = ref_close_eff | maint.tbl_close | maint.pwr_close | (maint.abo_close & {NUM_RANKS{!maint.abo_col_allow}});
  end

  // Maintenance candidates: the first owner action that can go two cycles ahead
  vt_row_pick_t maint_row_d;
  vt_col_pick_t maint_col_d;
  vt_row_pick_t idle_row_d;
  logic [NUM_RANKS-1:0] rank_closed_eff;
  logic [NUM_RANKS-1:0][BANK_IDX-1:0] idx_closed;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [LOOK_W-1:0] row_req_rem(
      vt_maint_req_t req, logic [NUM_RANKS-1:0][RK_CMDS-1:0][LOOK_W-1:0] rank_rem,
      logic [BANKS-1:0][LOOK_W-1:0] act_rem, logic [BANKS-1:0][LOOK_W-1:0] pre_rem);
    automatic bank_idx_t b = BI_W'({req.rank, req.bg, req.bank});
    case (req.row_cmd)
      ROW_ACT: return act_rem[b];
      ROW_PRE: return pre_rem[b];
      default: return rank_rem[req.rank][rank_cmd_of_row(req.row_cmd, req.bank)];
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    rank_closed_eff = rank_closed & ~rank_row_busy;
    idx_closed = '1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (bank_open[b] || rank_row_busy[b/BANKS_PER_RANK])
        idx_closed[b/BANKS_PER_RANK][b%BANK_IDX] = 1'b0;
    end
    maint_row_d = '0;
    maint_col_d = '0;

    // Catch-up REFsb: precharge the lowest open bank of its index
    sb_pre = '0;
    for (int unsigned g = BANK_GROUPS; g > 0; g--) begin
      automatic bank_idx_t b = BI_W'({maint.ref_req.rank, BG_W'(g - 1), maint.ref_req.bank});
      if (sb_close_q[maint.ref_req.rank] && bank_open[b] && !bank_busy[b] && !col_flight_bank[b]
          && tc.pre_rem[b] <= AHEAD2) begin
        sb_pre = '{
            valid: 1'b1,
            src: SRC_CLOSE,
            from_wq: 1'b0,
            idx: '0,
            cmd: ROW_PRE,
            rank: maint.ref_req.rank,
            bg: BG_W'(g - 1),
            bank: maint.ref_req.bank,
            addr: '0
        };
      end
    end

    for (int unsigned o = OWNERS; o > 0; o--) begin
      automatic vt_maint_req_t req = owner_req[o-1];
      automatic
      logic
      close_first = (req.row_cmd == ROW_REFSB) ? !idx_closed[req.rank][req.bank] : needs_closed(
          req.row_cmd
      ) && !rank_closed_eff[req.rank];

      // Column request (MRR)
      if (req.valid && req.slot == MAINT_COL && !maint_col_flight && !rank_row_busy[req.rank]
          && tc.rank_rem[req.rank][RK_MRR] <= AHEAD2) begin
        maint_col_d = '{
            valid: 1'b1,
            src: SRC_MAINT,
            from_wq: 1'b0,
            idx: '0,
            rmw: 1'b0,
            cmd: COL_MRR,
            rank: req.rank,
            bg: '0,
            bank: '0,
            addr: COL_ADDR_W'(req.mr_addr)
        };
      end

      // Claimed ranks close first
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (owner_close[o-1][r] && !rank_closed[r] && !rank_row_busy[r] && tc.rank_rem[r][RK_PREAB] <= AHEAD2) begin
          maint_row_d = '{
              valid: 1'b1,
              src: SRC_CLOSE,
              from_wq: 1'b0,
              idx: '0,
              cmd: ROW_PREAB,
              rank: RANK_W'(r),
              bg: '0,
              bank: '0,
              addr: '0
          };
        end
      end

      if (o == 2 && sb_pre.valid) maint_row_d = sb_pre;

      // Row request, once the banks it needs closed are closed
      if (req.valid && req.slot == MAINT_ROW && !rank_row_busy[req.rank]) begin
        if (!close_first && !maint_row_flight && row_req_rem(
                req, tc.rank_rem, tc.act_rem, tc.pre_rem
            ) <= AHEAD2) begin
          maint_row_d = '{
              valid: 1'b1,
              src: SRC_MAINT,
              from_wq: 1'b0,
              idx: '0,
              cmd: req.row_cmd,
              rank: req.rank,
              bg: req.bg,
              bank: req.bank,
              addr: {req.mr_addr, req.mr_data}
          };
        end
      end
    end

    // Page-policy precharge of the lowest idle bank
    idle_row_d = '0;
    for (int unsigned b = BANKS; b > 0; b--) begin
      if (close_req[b-1] && !bank_busy[b-1] && !col_flight_bank[b-1] && !reserved[b-1]
          && !close_any[(b-1)/BANKS_PER_RANK] && tc.pre_rem[b-1] <= AHEAD2) begin
        idle_row_d = '{
            valid: 1'b1,
            src: SRC_IDLE,
            from_wq: 1'b0,
            idx: '0,
            cmd: ROW_PRE,
            rank: RANK_W'((b - 1) / BANKS_PER_RANK),
            bg: BG_W'(((b - 1) / BANK_IDX) % BANK_GROUPS),
            bank: BA_W'((b - 1) % BANK_IDX),
            addr: '0
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_row <= '0;
      maint_col <= '0;
      idle_row  <= '0;
    end else begin
      maint_row <= maint_row_d;
      maint_col <= maint_col_d;
      idle_row  <= idle_row_d;
    end
  end

endmodule
