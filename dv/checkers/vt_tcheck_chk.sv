// Issued commands against the timing checker's own readiness
module vt_tcheck_chk
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input vt_row_slot_t                                                         row,
    input vt_col_slot_t                                                         col,
    input logic         [NUM_RANKS*BANKS_PER_RANK-1:0][ LOOK_W-1:0]             act_rem,
    input logic         [NUM_RANKS*BANKS_PER_RANK-1:0][ LOOK_W-1:0]             pre_rem,
    input logic         [NUM_RANKS*BANKS_PER_RANK-1:0][ LOOK_W-1:0]             rd_rem,
    input logic         [NUM_RANKS*BANKS_PER_RANK-1:0][ LOOK_W-1:0]             wr_rem,
    input logic         [               NUM_RANKS-1:0][RK_CMDS-1:0][LOOK_W-1:0] rank_rem
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;

  logic [$clog2(BANKS)-1:0] row_bank;
  logic [$clog2(BANKS)-1:0] col_bank;
  logic [LOOK_W-1:0] row_rem;
  logic [LOOK_W-1:0] col_rem;

  assign row_bank = $clog2(BANKS)'({row.rank, row.bg, row.bank});
  assign col_bank = $clog2(BANKS)'({col.rank, col.bg, col.bank});

  always_comb begin
    case (row.cmd)
      ROW_ACT: row_rem = act_rem[row_bank];
      ROW_PRE: row_rem = pre_rem[row_bank];
      default: row_rem = rank_rem[row.rank][rank_cmd_of_row(row.cmd, row.bank)];
    endcase
    case (col.cmd)
      COL_RD:  col_rem = rd_rem[col_bank];
      COL_WR:  col_rem = wr_rem[col_bank];
      default: col_rem = rank_rem[col.rank][RK_MRR];
    endcase
  end

  // Row command no earlier than its rules allow
  a_row_timing :
  assert property (@(posedge clk) disable iff (!rst_n) row.valid |-> row_rem <= LOOK_W'(row.phase));

  // Column command no earlier than its rules allow
  a_col_timing :
  assert property (@(posedge clk) disable iff (!rst_n) col.valid |-> col_rem <= LOOK_W'(col.phase));

  // Same-cycle pair
  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pair_legal(row, col));

  // Row command codes in range
  a_row_code :
  assert property (@(posedge clk) disable iff (!rst_n) row.valid |-> row.cmd <= ROW_SRX);

  // MRR addresses bank group 0
  a_mrr_bg :
  assert property (@(posedge clk) disable iff (!rst_n)
                   col.valid && col.cmd == COL_MRR |-> col.bg == '0 && col.bank == '0);

endmodule

bind vt_tcheck vt_tcheck_chk #(
    .NUM_RANKS(NUM_RANKS)
) u_vt_tcheck_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row(row),
    .col(col),
    .act_rem(tc.act_rem),
    .pre_rem(tc.pre_rem),
    .rd_rem(tc.rd_rem),
    .wr_rem(tc.wr_rem),
    .rank_rem(tc.rank_rem)
);
