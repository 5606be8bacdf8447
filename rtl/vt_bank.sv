// Open rows of one subchannel and the page policy.
// The state follows the commands on the slots, so the queue sees every command
// issued before this cycle. Each bank also counts the cycles it has stayed open
// with no queued hit, and the policy asks for a precharge once that count reaches
// its limit. The limit is two cycles for closed page and ADAPT_IDLE for adaptive.
module vt_bank
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Page policy fields and the command fields that name a bank
    input  vt_pkg::vt_cfg_t                                           cfg,
    input  vt_row_slot_t                                              row_cmd,
    input  vt_col_slot_t                                              col_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [NUM_RANKS*BANKS_PER_RANK-1:0]            hit_pending,
    output logic            [NUM_RANKS*BANKS_PER_RANK-1:0]            bank_open,
    output logic            [NUM_RANKS*BANKS_PER_RANK-1:0][ROW_W-1:0] bank_row,
    output logic            [NUM_RANKS*BANKS_PER_RANK-1:0]            close_req,
    output logic            [               NUM_RANKS-1:0]            rank_closed
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BANK_IDX = 1 << BA_W;

  // A closed-page bank waits this long so that the hit behind its ACT is seen
  localparam logic [CYC_W-1:0] CLOSED_PAGE_IDLE = CYC_W'(2);

  typedef enum logic {
    BANK_CLOSED = 1'b0,
    BANK_OPEN   = 1'b1
  } vt_bank_state_e;

  vt_bank_state_e [BANKS-1:0] state_q;
  logic [BANKS-1:0][ROW_W-1:0] row_q;
  logic [BANKS-1:0][CYC_W-1:0] idle_q;
  logic [CYC_W-1:0] idle_limit;

  always_comb begin
    case (cfg.page_policy)
      PAGE_CLOSED: idle_limit = CLOSED_PAGE_IDLE;
      PAGE_ADAPTIVE:
      idle_limit = (cfg.adapt_idle_cyc > CLOSED_PAGE_IDLE) ? cfg.adapt_idle_cyc : CLOSED_PAGE_IDLE;
      default: idle_limit = '1;
    endcase
  end

  // Bank state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {BANKS{BANK_CLOSED}};
      row_q   <= '0;
      idle_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
          for (int unsigned k = 0; k < BANK_IDX; k++) begin
            automatic int unsigned b = r * BANKS_PER_RANK + g * BANK_IDX + k;
            automatic logic row_here = row_cmd.valid && row_cmd.rank == RANK_W'(r);
            automatic
            logic
            row_bank = row_here && row_cmd.bg == BG_W'(g) && row_cmd.bank == BA_W'(k);
            automatic
            logic
            col_bank = col_cmd.valid && col_cmd.cmd != COL_MRR && col_cmd.rank == RANK_W'(r)
                && col_cmd.bg == BG_W'(g) && col_cmd.bank == BA_W'(k);

            if (row_bank && row_cmd.cmd == ROW_ACT) begin
              state_q[b] <= BANK_OPEN;
              row_q[b]   <= row_cmd.addr;
            end
            if ((row_bank && row_cmd.cmd == ROW_PRE) || (row_here && row_cmd.cmd == ROW_PREAB)) begin
              state_q[b] <= BANK_CLOSED;
            end

            // Idle count of an open bank with no queued hit
            if ((row_bank && row_cmd.cmd == ROW_ACT) || col_bank || hit_pending[b] || state_q[b] == BANK_CLOSED) begin
              idle_q[b] <= '0;
            end else if (idle_q[b] != '1) begin
              idle_q[b] <= idle_q[b] + CYC_W'(1);
            end
          end
        end
      end
    end
  end

  always_comb begin
    rank_closed = '1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_open[b] = state_q[b] == BANK_OPEN;
      bank_row[b] = row_q[b];
      close_req[b] = bank_open[b] && cfg.page_policy != PAGE_OPEN && !hit_pending[b] && idle_q[b] >= idle_limit;
      if (bank_open[b]) rank_closed[b/BANKS_PER_RANK] = 1'b0;
    end
  end

endmodule
