// Timing commit: makes its own quiescent point, then applies the shadow set.
// It claims every rank of every subchannel (no new ACT, close every bank),
// ignores rank_closed for a few cycles while commands already picked drain
// out of the scheduler, waits until every rank reports closed, then waits
// T_RP + T_RFC of the live set so a last precharge or a running refresh ends
// under the timing it started with. The set is applied and the claim dropped.
module vt_init_commit
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                                commit_start,
    input  logic [    TCK_W-1:0]                t_rp,
    input  logic [    TCK_W-1:0]                t_rfc,
    input  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_closed,
    output logic                                busy,
    output logic [NUM_RANKS-1:0]                claim,
    output logic                                apply,
    output logic                                done
);

  localparam int unsigned CLAIM_GUARD = 4;
  localparam int unsigned GUARD_W = $clog2(CLAIM_GUARD + 1);
  localparam int unsigned SETTLE_W = TCK_W + 1 - PHASE_W;

  typedef enum logic [2:0] {
    S_IDLE,
    S_GUARD,
    S_CLOSE,
    S_SETTLE,
    S_APPLY
  } state_e;

  state_e                state_q;
  logic   [ GUARD_W-1:0] guard_q;
  logic   [SETTLE_W-1:0] settle_q;
  logic   [     TCK_W:0] settle_tck;

  // tCK to cycles, rounded up
  assign settle_tck = (TCK_W + 1)'(t_rp) + (TCK_W + 1)'(t_rfc) + (TCK_W + 1)'(PHASES - 1);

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
          end else begin
            apply   <= 1'b1;
            state_q <= S_APPLY;
          end
        end
        S_APPLY: begin
          claim   <= '0;
          done    <= 1'b1;
          state_q <= S_IDLE;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign busy = state_q != S_IDLE;

endmodule
