// Flat-port wrapper around vt_tcheck for the cocotb tests
module tb_vt_tcheck
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  vt_timing_t                                        timing,
    input  logic                                              row_valid,
    input  logic       [                                 3:0] row_cmd,
    input  logic       [                          RANK_W-1:0] row_rank,
    input  logic       [                            BG_W-1:0] row_bg,
    input  logic       [                            BA_W-1:0] row_bank,
    input  logic       [                         PHASE_W-1:0] row_phase,
    input  logic                                              col_valid,
    input  logic       [                                 1:0] col_cmd,
    input  logic       [                          RANK_W-1:0] col_rank,
    input  logic       [                            BG_W-1:0] col_bg,
    input  logic       [                            BA_W-1:0] col_bank,
    input  logic       [                         PHASE_W-1:0] col_phase,
    output logic       [ NUM_RANKS*BANKS_PER_RANK*LOOK_W-1:0] act_rem,
    output logic       [ NUM_RANKS*BANKS_PER_RANK*LOOK_W-1:0] pre_rem,
    output logic       [ NUM_RANKS*BANKS_PER_RANK*LOOK_W-1:0] rd_rem,
    output logic       [ NUM_RANKS*BANKS_PER_RANK*LOOK_W-1:0] wr_rem,
    output logic       [        NUM_RANKS*BANKS_PER_RANK-1:0] act_ok,
    output logic       [        NUM_RANKS*BANKS_PER_RANK-1:0] rd_ok,
    output logic       [NUM_RANKS*BANKS_PER_RANK*PHASE_W-1:0] act_phase,
    output logic       [NUM_RANKS*BANKS_PER_RANK*PHASE_W-1:0] rd_phase,
    output logic       [        NUM_RANKS*RK_CMDS*LOOK_W-1:0] rank_rem,
    output logic       [               NUM_RANKS*RK_CMDS-1:0] rank_ok,
    output logic       [       NUM_RANKS*RK_CMDS*PHASE_W-1:0] rank_phase,
    output logic       [       NUM_RANKS*FAW_ACTS*LOOK_W-1:0] faw_rem,
    output logic                                              busy0,
    output logic                                              pair_ok,
    output logic       [        NUM_RANKS*BANKS_PER_RANK-1:0] act_soon,
    output logic       [        NUM_RANKS*BANKS_PER_RANK-1:0] pre_soon,
    output logic       [        NUM_RANKS*BANKS_PER_RANK-1:0] rd_soon,
    output logic       [        NUM_RANKS*BANKS_PER_RANK-1:0] wr_soon,
    output logic       [               NUM_RANKS*RK_CMDS-1:0] rank_soon
);

  vt_cfg_t cfg;
  vt_tcheck_if #(.NUM_RANKS(NUM_RANKS)) tc ();
  // The issue-stage outputs are covered by the scheduler tests
  // verilator lint_off UNUSEDSIGNAL
  vt_held_t [NUM_RANKS*BANKS_PER_RANK-1:0][CLASSES-1:0] bank_held;
  vt_held_t [NUM_RANKS-1:0][RK_CMDS-1:0] rank_held;
  vt_held_t [NUM_RANKS-1:0][1:0] faw_held;
  logic [NUM_RANKS-1:0] in_pd;
  logic [NUM_RANKS-1:0] in_sr;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    cfg = '0;
    cfg.timing = timing;
  end

  assign tc.row = '{
          valid: row_valid,
          cmd: vt_row_cmd_e'(row_cmd),
          rank: row_rank,
          bg: row_bg,
          bank: row_bank,
          addr: '0,
          phase: row_phase
      };
  assign tc.col = '{
          valid: col_valid,
          cmd: vt_col_cmd_e'(col_cmd),
          rank: col_rank,
          bg: col_bg,
          bank: col_bank,
          addr: '0,
          phase: col_phase
      };

  vt_tcheck #(
      .NUM_RANKS(NUM_RANKS)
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

  assign act_rem = tc.act_rem;
  assign pre_rem = tc.pre_rem;
  assign rd_rem = tc.rd_rem;
  assign wr_rem = tc.wr_rem;
  assign act_ok = tc.act_ok;
  assign rd_ok = tc.rd_ok;
  assign act_phase = tc.act_phase;
  assign rd_phase = tc.rd_phase;
  assign rank_rem = tc.rank_rem;
  assign rank_ok = tc.rank_ok;
  assign rank_phase = tc.rank_phase;
  assign faw_rem = tc.faw_rem;
  assign busy0 = tc.busy0;
  assign pair_ok = tc.pair_ok;


endmodule
