// Timing commit: makes its own quiescent point, then applies the shadow set.
// It claims every rank of every subchannel (no new ACT, close every bank) and
// holds refresh, table and power entry requests, ignores rank_closed for a few
// cycles while commands already picked drain out of the scheduler, waits until
// every rank reports closed, then waits T_RP + T_RFC so a last precharge or a
// running refresh ends. Every wait takes the larger of the live and shadow value.
module vt_init_commit
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                                        commit_start,
    // verilator lint_off UNUSEDSIGNAL
    // Only the rank-level and precharge timings matter here
    input  vt_timing_t                                  timing_live,
    input  vt_timing_t                                  timing_next,
    // verilator lint_on UNUSEDSIGNAL
    input  vt_row_slot_t [NUM_SUBCH-1:0]                row_issued,
    input  logic         [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_closed,
    output logic                                        busy,
    output logic                                        hold,
    output logic         [NUM_RANKS-1:0]                claim,
    output logic                                        apply,
    output logic                                        done
);

  localparam int unsigned CLAIM_GUARD = 4;
  localparam int unsigned GUARD_W = $clog2(CLAIM_GUARD + 1);
  localparam int unsigned SETTLE_W = TCK_W + 1 - PHASE_W;
  localparam int unsigned QUIET_W = TCK_W + 1 - PHASE_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_GUARD,
    S_CLOSE,
    S_SETTLE,
    S_APPLY,
    S_LIVE
  } state_e;

  state_e                            state_q;
  logic   [  GUARD_W-1:0]            guard_q;
  logic   [ SETTLE_W-1:0]            settle_q;
  logic   [      TCK_W:0]            settle_tck;
  logic   [    TCK_W-1:0]            worst_rp_q;
  logic   [    TCK_W-1:0]            worst_rfc_q;
  logic   [    TCK_W-1:0]            worst_rfcsb_q;
  logic   [    TCK_W-1:0]            worst_rfm_q;
  logic   [    TCK_W-1:0]            worst_xp_q;
  logic   [    TCK_W-1:0]            worst_xs_q;
  logic   [    TCK_W-1:0]            worst_mrd_q;
  logic   [    TCK_W-1:0]            worst_pd_q;
  logic   [    TCK_W-1:0]            worst_csr_q;
  logic   [NUM_SUBCH-1:0][TCK_W-1:0] rank_tck_q;
  logic   [NUM_SUBCH-1:0]            rank_cmd_q;
  logic   [  QUIET_W-1:0]            quiet_q;
  logic   [  QUIET_W-1:0]            quiet_load;

  function automatic logic [TCK_W-1:0] larger(logic [TCK_W-1:0] a, logic [TCK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Larger of live and shadow value, for the timings the commit waits on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worst_rp_q    <= '0;
      worst_rfc_q   <= '0;
      worst_rfcsb_q <= '0;
      worst_rfm_q   <= '0;
      worst_xp_q    <= '0;
      worst_xs_q    <= '0;
      worst_mrd_q   <= '0;
      worst_pd_q    <= '0;
      worst_csr_q   <= '0;
    end else begin
      worst_rp_q    <= larger(timing_live.t_rp, timing_next.t_rp);
      worst_rfc_q   <= larger(timing_live.t_rfc, timing_next.t_rfc);
      worst_rfcsb_q <= larger(timing_live.t_rfcsb, timing_next.t_rfcsb);
      worst_rfm_q   <= larger(timing_live.t_rfm, timing_next.t_rfm);
      worst_xp_q    <= larger(timing_live.t_xp, timing_next.t_xp);
      worst_xs_q    <= larger(timing_live.t_xs, timing_next.t_xs);
      worst_mrd_q   <= larger(timing_live.t_mrd, timing_next.t_mrd);
      worst_pd_q    <= larger(timing_live.t_pd, timing_next.t_pd);
      worst_csr_q   <= larger(timing_live.t_csr, timing_next.t_csr);
    end
  end

  // Rank-level commands seen on the row slots, with the time they hold their rank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_cmd_q <= '0;
      rank_tck_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
        rank_cmd_q[k] <= row_issued[k].valid;
        unique case (row_issued[k].cmd)
          ROW_REFAB: rank_tck_q[k] <= worst_rfc_q;
          ROW_REFSB: rank_tck_q[k] <= worst_rfcsb_q;
          ROW_RFMAB: rank_tck_q[k] <= worst_rfm_q;
          ROW_MRW:   rank_tck_q[k] <= worst_mrd_q;
          ROW_PDE:   rank_tck_q[k] <= worst_pd_q;
          ROW_PDX:   rank_tck_q[k] <= worst_xp_q;
          ROW_SRE:   rank_tck_q[k] <= worst_csr_q;
          ROW_SRX:   rank_tck_q[k] <= worst_xs_q;
          default: begin
            rank_cmd_q[k] <= 1'b0;
            rank_tck_q[k] <= '0;
          end
        endcase
      end
    end
  end

  // Quiet count: cycles until the last rank-level command has run out under
  // both sets. An RFM of an alert that arrives during the commit still goes,
  // because the alert window cannot wait, so the commit waits for it here.
  always_comb begin
    quiet_load = (quiet_q != '0) ? quiet_q - 1'b1 : '0;
    for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
      // The command's phase and the two register stages are covered by one extra cycle
      if (rank_cmd_q[k] && QUIET_W'((rank_tck_q[k] >> PHASE_W) + 2'd2) > quiet_load) begin
        quiet_load = QUIET_W'((rank_tck_q[k] >> PHASE_W) + 2'd2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else begin
      quiet_q <= quiet_load;
    end
  end

  // tCK to cycles, rounded up
  assign settle_tck = (TCK_W + 1)'(worst_rp_q) + (TCK_W + 1)'(worst_rfc_q) +
      (TCK_W + 1)'(PHASES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= S_IDLE;
      guard_q  <= '0;
      settle_q <= '0;
      claim    <= '0;
      apply    <= 1'b0;
      done     <= 1'b0;
    end else begin
      apply <= 1'b0;
      done  <= 1'b0;
      unique case (state_q)
        S_IDLE: begin
          if (commit_start) begin
            claim   <= '1;
            guard_q <= GUARD_W'(CLAIM_GUARD);
            state_q <= S_GUARD;
          end
        end
        S_GUARD: begin
          if (guard_q != '0) begin
            guard_q <= guard_q - 1'b1;
          end else begin
            state_q <= S_CLOSE;
          end
        end
        S_CLOSE: begin
          settle_q <= SETTLE_W'(settle_tck >> PHASE_W);
          if (&rank_closed) begin
            state_q <= S_SETTLE;
          end
        end
        S_SETTLE: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (quiet_q == '0) begin
            apply   <= 1'b1;
            state_q <= S_APPLY;
          end
        end
        // Units keep registered copies of cfg, so the claim holds one cycle
        // after the new set is live to let every copy catch up.
        S_APPLY: begin
          state_q <= S_LIVE;
        end
        S_LIVE: begin
          claim   <= '0;
          done    <= 1'b1;
          state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy = state_q != S_IDLE;

  // Refresh, table and power entry requests wait from the claim until the set is live
  assign hold = busy;

endmodule
