// Timing commit: the new set is applied only once every rank-level command has run out
module vt_commit_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apply,
    input logic                         busy,
    input vt_row_slot_t [NUM_SUBCH-1:0] row_issued,
    input vt_timing_t                   timing_live,
    input vt_timing_t                   timing_next
);

  localparam int unsigned LEFT_W = TCK_W + 1;

  logic [NUM_SUBCH-1:0][LEFT_W-1:0] left_q;

  function automatic logic [TCK_W-1:0] larger(logic [TCK_W-1:0] a, logic [TCK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Time a command holds its rank, in tCK, under the larger of both sets
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [TCK_W-1:0] hold_tck(vt_row_cmd_e cmd, vt_timing_t a, vt_timing_t b);
    case (cmd)
      ROW_REFAB: return larger(a.t_rfc, b.t_rfc);
      ROW_REFSB: return larger(a.t_rfcsb, b.t_rfcsb);
      ROW_RFMAB: return larger(a.t_rfm, b.t_rfm);
      ROW_MRW:   return larger(a.t_mrd, b.t_mrd);
      ROW_PDE:   return larger(a.t_pd, b.t_pd);
      ROW_PDX:   return larger(a.t_xp, b.t_xp);
      ROW_SRE:   return larger(a.t_csr, b.t_csr);
      ROW_SRX:   return larger(a.t_xs, b.t_xs);
      default:   return '0;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Cycles each subchannel's last rank-level command still runs, from its phase
  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_left
    logic [LEFT_W-1:0] need;

    assign need = LEFT_W'((LEFT_W'(hold_tck(
        row_issued[k].cmd, timing_live, timing_next
    )) + LEFT_W'(row_issued[k].phase) + LEFT_W'(PHASES - 1)) >> PHASE_W);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        left_q[k] <= '0;
      end else if (row_issued[k].valid && need > left_q[k]) begin
        left_q[k] <= need - 1'b1;
      end else if (left_q[k] != '0) begin
        left_q[k] <= left_q[k] - 1'b1;
      end
    end
  end

  a_apply_after_rank_commands :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> left_q == '0);

  a_apply_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> busy);

endmodule

bind vt_init_commit vt_commit_chk #(
    .NUM_SUBCH(NUM_SUBCH)
) u_vt_commit_chk (
    .clk,
    .rst_n,
    .apply,
    .busy,
    .row_issued,
    .timing_live,
    .timing_next
);
