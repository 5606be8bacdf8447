// Init and ZQ table sequencer.
// A run walks its table from entry 0 to an end entry or the last entry. An MRW
// or MRR entry first claims the ranks of its mask that rest in power-down or
// self-refresh, which wakes them, and claims the others once none rests. It then
// goes to each rank in its mask in turn and holds the request until the command
// shows on the scheduler's slot. An MRR waits for its data, so the data needs no tag.
module vt_tblseq
  import vt_pkg::*;
  import vt_init_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                             init_start,
    input  logic                             phy_ready,
    input  logic                             zq_en,
    // Timing-safe mode: a ZQ run starts only inside a REF window
    input  logic                             zq_hold,
    input  logic          [  LONG_CYC_W-1:0] zq_interval,
    input  vt_tbl_entry_t [INIT_ENTRIES-1:0] init_table,
    input  vt_tbl_entry_t [  ZQ_ENTRIES-1:0] zq_table,
    output logic                             init_busy,
    output logic                             init_done,
    output logic                             init_done_event,
    output logic                             dram_reset_n,
    output vt_mrr_data_t                     mrr_data,

    // Scheduler side, per subchannel
    output vt_maint_req_t [NUM_SUBCH-1:0]                tbl_req,
    output logic          [NUM_SUBCH-1:0][NUM_RANKS-1:0] claim,
    // Ranks in power-down or self-refresh
    input  logic          [NUM_SUBCH-1:0][NUM_RANKS-1:0] resting,
    input  vt_row_slot_t  [NUM_SUBCH-1:0]                row_issued,
    input  vt_col_slot_t  [NUM_SUBCH-1:0]                col_issued,
    input  logic          [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_closed,

    input logic                 mrr_valid,
    input logic [MR_DATA_W-1:0] mrr_value
);

  localparam int unsigned TARGETS = NUM_SUBCH * NUM_RANKS;
  localparam int unsigned TARGET_W = TARGETS > 1 ? $clog2(TARGETS) : 1;
  localparam int unsigned CLAIM_GUARD = 4;
  localparam int unsigned GUARD_W = $clog2(CLAIM_GUARD + 1);

  typedef enum logic [2:0] {
    S_IDLE,
    S_FETCH,
    S_DECODE,
    S_CLAIM,
    S_ISSUE,
    S_MRR_DATA,
    S_WAIT,
    S_DONE
  } state_e;

  state_e                           state_q;
  logic                             zq_run_q;
  logic          [INIT_ENTRY_W-1:0] index_q;
  vt_tbl_entry_t                    entry_q;
  logic          [     TARGETS-1:0] remaining_q;
  logic          [  LONG_CYC_W-1:0] wait_q;
  logic          [     GUARD_W-1:0] guard_q;
  logic                             init_pending_q;
  logic                             init_running;
  logic                             last_entry;
  logic          [    TARGET_W-1:0] target;
  logic                             target_subch;
  logic                             target_rank;
  logic          [   NUM_RANKS-1:0] entry_ranks;
  logic          [     TARGETS-1:0] entry_targets;
  logic          [     TARGETS-1:0] entry_resting;
  logic          [     TARGETS-1:0] claim_q;
  logic          [   NUM_SUBCH-1:0] issued;
  logic                             target_issued;
  logic                             target_closed;
  logic                             is_mrr;
  logic                             zq_due_q;
  logic          [  LONG_CYC_W-1:0] zq_timer_q;

  assign init_running = state_q != S_IDLE && !zq_run_q;
  assign init_busy = init_pending_q || init_running;
  assign last_entry   = zq_run_q ? index_q == INIT_ENTRY_W'(ZQ_ENTRIES - 1)
                                 : index_q == INIT_ENTRY_W'(INIT_ENTRIES - 1);
  assign is_mrr = entry_q.cmd == TBL_MRR;
  assign claim = claim_q;
  assign entry_resting = entry_targets & resting;

  // Ranks and targets of the entry
  always_comb begin
    entry_ranks   = entry_q.rank_mask[NUM_RANKS-1:0];
    entry_targets = '0;
    for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
      entry_targets[k*NUM_RANKS+:NUM_RANKS] = entry_ranks;
    end
  end

  // Lowest remaining target
  always_comb begin
    target = '0;
    for (int i = TARGETS - 1; i >= 0; i--) begin
      if (remaining_q[i]) begin
        target = TARGET_W'(i);
      end
    end
  end

  always_comb begin
    target_issued = 1'b0;
    target_closed = 1'b0;
    target_subch  = 1'b0;
    target_rank   = 1'b0;
    for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (32'(target) == k * NUM_RANKS + r) begin
          target_subch  = 1'(k);
          target_rank   = 1'(r);
          target_issued = issued[k] && 32'(is_mrr ? col_issued[k].rank : row_issued[k].rank) == r;
          target_closed = rank_closed[k][r];
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_issued
    assign issued[k] = is_mrr ? col_issued[k].valid && col_issued[k].cmd == COL_MRR
                              : row_issued[k].valid && row_issued[k].cmd == ROW_MRW;
  end

  // Requests drop in the cycle their command shows on the slot
  always_comb begin
    for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
      tbl_req[k]         = '0;
      tbl_req[k].slot    = is_mrr ? MAINT_COL : MAINT_ROW;
      tbl_req[k].row_cmd = ROW_MRW;
      tbl_req[k].col_cmd = COL_MRR;
      tbl_req[k].mr_addr = entry_q.ma;
      tbl_req[k].mr_data = entry_q.op;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (32'(target) == k * NUM_RANKS + r) begin
          tbl_req[k].valid = state_q == S_ISSUE && !target_issued;
          tbl_req[k].rank  = RANK_W'(r);
        end
      end
    end
  end

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= S_IDLE;
      zq_run_q        <= 1'b0;
      index_q         <= '0;
      remaining_q     <= '0;
      wait_q          <= '0;
      guard_q         <= '0;
      claim_q         <= '0;
      init_pending_q  <= 1'b0;
      init_done       <= 1'b0;
      init_done_event <= 1'b0;
      dram_reset_n    <= 1'b0;
    end else begin
      init_done_event <= 1'b0;
      if (init_start && phy_ready && !init_busy) begin
        init_pending_q <= 1'b1;
        dram_reset_n   <= 1'b1;
      end
      if (guard_q != '0) begin
        guard_q <= guard_q - 1'b1;
      end

      unique case (state_q)
        S_IDLE: begin
          index_q <= '0;
          if (init_pending_q) begin
            init_pending_q <= 1'b0;
            init_done      <= 1'b0;
            zq_run_q       <= 1'b0;
            state_q        <= S_FETCH;
          end else if (zq_due_q && !zq_hold) begin
            zq_run_q <= 1'b1;
            state_q  <= S_FETCH;
          end
        end
        S_FETCH: state_q <= S_DECODE;
        S_DECODE: begin
          wait_q      <= entry_q.wait_cyc;
          remaining_q <= entry_targets;
          unique case (entry_q.cmd)
            TBL_END:  state_q <= S_DONE;
            TBL_WAIT: state_q <= S_WAIT;
            default: begin
              if (entry_ranks == '0) begin
                state_q <= S_WAIT;
              end else begin
                claim_q <= claim_q | entry_resting;
                guard_q <= GUARD_W'(CLAIM_GUARD);
                state_q <= S_CLAIM;
              end
            end
          endcase
        end
        // Busy ranks are claimed only once the resting ones are awake, so their
        // traffic does not wait out a wake-up
        S_CLAIM: begin
          if (entry_resting != '0) begin
            claim_q <= claim_q | entry_resting;
          end else if ((entry_targets & ~claim_q) != '0) begin
            claim_q <= claim_q | entry_targets;
            guard_q <= GUARD_W'(CLAIM_GUARD);
          end else if (guard_q == '0 && target_closed) begin
            state_q <= S_ISSUE;
          end
        end
        S_ISSUE: begin
          if (target_issued) begin
            if (is_mrr) begin
              state_q <= S_MRR_DATA;
            end else begin
              remaining_q[target] <= 1'b0;
              state_q             <= remaining_q == (TARGETS'(1) << target) ? S_WAIT : S_CLAIM;
            end
          end
        end
        S_MRR_DATA: begin
          if (mrr_valid) begin
            remaining_q[target] <= 1'b0;
            state_q             <= remaining_q == (TARGETS'(1) << target) ? S_WAIT : S_CLAIM;
          end
        end
        S_WAIT: begin
          if (wait_q != '0) begin
            wait_q <= wait_q - 1'b1;
          end else if (last_entry) begin
            state_q <= S_DONE;
          end else begin
            index_q <= index_q + 1'b1;
            state_q <= S_FETCH;
          end
        end
        S_DONE: begin
          claim_q <= '0;
          state_q <= S_IDLE;
          if (!zq_run_q) begin
            init_done       <= 1'b1;
            init_done_event <= 1'b1;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_FETCH) begin
      entry_q <= zq_run_q ? zq_table[index_q[ZQ_ENTRY_W-1:0]] : init_table[index_q];
    end
  end

  // MRR capture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrr_data <= '0;
    end else if (state_q == S_MRR_DATA && mrr_valid) begin
      mrr_data.valid    <= 1'b1;
      mrr_data.zq_table <= zq_run_q;
      mrr_data.subch    <= target_subch;
      mrr_data.rank     <= target_rank;
      mrr_data.entry    <= index_q;
      mrr_data.data     <= mrr_value;
    end
  end

  // ZQ interval timer, running once init is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zq_timer_q <= '0;
      zq_due_q   <= 1'b0;
    end else if (!zq_en || !init_done) begin
      zq_timer_q <= '0;
      zq_due_q   <= 1'b0;
    end else begin
      if (state_q == S_IDLE && zq_due_q && !init_pending_q && !zq_hold) begin
        zq_due_q <= 1'b0;
      end else if (!zq_due_q && zq_timer_q + 1'b1 >= zq_interval) begin
        zq_due_q <= 1'b1;
      end
      zq_timer_q <= zq_due_q ? '0 : zq_timer_q + 1'b1;
    end
  end

endmodule
