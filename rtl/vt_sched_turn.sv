// Bank turns between ports. Each bank keeps the port of its last ACT (the
// opener), and a ready miss of another port waits for a turn there, one bank
// per port. Once the opener's hits have had ROW_TURN column commands while it
// also has a miss of its own at the bank, we close the bank for the waiting
// port, and the opener and the later waiting ports get no ACT there until the
// first waiting port after the opener has had its ACT.
module vt_sched_turn
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH = 64,
    parameter int unsigned WQ_DEPTH = 32,
    localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // ROW_TURN, tRP and the mode bit are used here
    input  vt_pkg::vt_cfg_t                                cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  vt_bus_mode_e                                   mode,
    input  logic            [ RQ_DEPTH-1:0]                rq_valid,
    input  logic            [ RQ_DEPTH-1:0]                rq_blocked,
    input  logic            [ RQ_DEPTH-1:0]                rq_row_hit,
    input  logic            [ RQ_DEPTH-1:0]                rq_aged,
    // verilator lint_off UNUSEDSIGNAL
    // Only the bank fields of each address are used here
    input  vt_line_addr_t   [ RQ_DEPTH-1:0]                rq_addr,
    input  vt_line_addr_t   [ WQ_DEPTH-1:0]                wq_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [ RQ_DEPTH-1:0][   PORT_W-1:0] rq_port,
    input  logic            [ WQ_DEPTH-1:0]                wq_valid,
    input  logic            [ WQ_DEPTH-1:0]                wq_blocked,
    input  logic            [ WQ_DEPTH-1:0]                wq_row_hit,
    input  logic            [ WQ_DEPTH-1:0]                wq_aged,
    input  logic            [ WQ_DEPTH-1:0][   PORT_W-1:0] wq_port,
    input  logic            [ WQ_DEPTH-1:0]                wq_scrub,
    input  logic            [ WQ_DEPTH-1:0]                wq_need_rmw_rd,
    input  logic            [ WQ_DEPTH-1:0]                wq_wr_ready,
    input  logic            [NUM_RANKS-1:0]                block_any,
    input  logic            [    BANKS-1:0]                reserved,
    // ACT-token holds of the previous cycle
    input  logic            [NUM_PORTS-1:0]                act_hold,
    input  logic            [    BANKS-1:0]                bank_open,
    // verilator lint_off UNUSEDSIGNAL
    // Command and bank fields of the slot and of the pick register
    input  vt_row_slot_t                                   row_cmd,
    input  vt_col_pick_t                                   col_pick,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                           act_valid,
    input  logic            [   PORT_W-1:0]                act_port,
    // Column commands of this bank that are not urgent are held back
    output logic            [    BANKS-1:0]                close,
    // Non-urgent ACTs of a port to this bank are held back
    output logic            [    BANKS-1:0][MAX_PORTS-1:0] act_block
);

  localparam int unsigned BI_W = $clog2(BANKS);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LAPSE_W = 10;

  // Picks made before a new close mask reaches stage 2: the pick register,
  // the mask register and the stage 1 register
  localparam logic [COUNT_W:0] PICK_LEAD = (COUNT_W + 1)'(3);

  // Cycles from a stage 1 decision to its command on the slot, plus the
  // turn register
  localparam logic [LAPSE_W-1:0] PICK_LATENCY = LAPSE_W'(4);

  typedef logic [BI_W-1:0] bank_idx_t;

  logic enable;
  logic [MAX_PORTS-1:0] hold;

  assign enable = !cfg.timing_safe && cfg.row_turn != '0;
  assign hold   = MAX_PORTS'(act_hold);

  // Ready misses and queued misses per port and bank, and aged hits per bank
  logic [NUM_PORTS-1:0][BANKS-1:0] ready_d, ready_q;
  logic [NUM_PORTS-1:0][BANKS-1:0] queued_d, queued_q;
  logic [BANKS-1:0] aged_hit_d, aged_hit_q;

  always_comb begin
    ready_d    = '0;
    queued_d   = '0;
    aged_hit_d = '0;

    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic bank_idx_t b = bank_idx_t'(bank_of(rq_addr[i]));
      automatic logic miss = rq_valid[i] && !rq_row_hit[i];
      automatic
      logic
      can_act = miss && !rq_blocked[i] && mode == MODE_READ
          && !block_any[rq_addr[i].rank] && !reserved[b] && !port_held(
          hold, rq_port[i]
      );
      if (rq_valid[i] && rq_row_hit[i] && rq_aged[i]) aged_hit_d[b] = 1'b1;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rq_port[i] == PORT_W'(p)) begin
          if (miss) queued_d[p][b] = 1'b1;
          if (can_act) ready_d[p][b] = 1'b1;
        end
      end
    end

    // Scrub writes belong to no port, so they neither wait for a turn nor keep one off
    for (int unsigned j = 0; j < WQ_DEPTH; j++) begin
      automatic bank_idx_t b = bank_idx_t'(bank_of(wq_addr[j]));
      automatic logic rmw = wq_need_rmw_rd[j];
      automatic logic write = wq_wr_ready[j] && !rmw;
      automatic logic miss = wq_valid[j] && !wq_row_hit[j] && !wq_scrub[j];
      automatic
      logic
      can_act = miss && !wq_blocked[j] && (rmw || (write && mode == MODE_DRAIN))
          && !block_any[wq_addr[j].rank] && !reserved[b] && !port_held(
          hold, wq_port[j]
      );
      if (wq_valid[j] && wq_row_hit[j] && wq_aged[j]) aged_hit_d[b] = 1'b1;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (wq_port[j] == PORT_W'(p)) begin
          if (miss) queued_d[p][b] = 1'b1;
          if (can_act) ready_d[p][b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q    <= '0;
      queued_q   <= '0;
      aged_hit_q <= '0;
    end else begin
      ready_q    <= ready_d;
      queued_q   <= queued_d;
      aged_hit_q <= aged_hit_d;
    end
  end

  // Slot ACT and picked column command, by bank
  bank_idx_t row_bank;
  bank_idx_t col_bank;
  logic row_act;
  logic col_queue;

  assign row_bank  = bank_idx_t'({row_cmd.rank, row_cmd.bg, row_cmd.bank});
  assign col_bank  = bank_idx_t'(col_bank_of(col_pick));
  assign row_act   = row_cmd.valid && row_cmd.cmd == ROW_ACT;
  assign col_queue = col_pick.valid && col_pick.src == SRC_QUEUE && col_pick.cmd != COL_MRR;

  // Turn state
  logic [BANKS-1:0][PORT_W-1:0] opener_q;
  logic [BANKS-1:0] opener_valid_q;
  logic [BANKS-1:0] lapsed_q;
  logic [BANKS-1:0][COUNT_W-1:0] count_q;
  logic [BANKS-1:0][LAPSE_W-1:0] closed_q;
  logic [NUM_PORTS-1:0] turn_valid_q;
  logic [NUM_PORTS-1:0][BI_W-1:0] turn_bank_q;
  logic [LAPSE_W-1:0] lapse_limit_q;

  logic [NUM_PORTS-1:0][BANKS-1:0] eligible;
  logic [BANKS-1:0][NUM_PORTS-1:0] waiting;
  logic [BANKS-1:0] any_wait;
  logic [BANKS-1:0][PORT_W-1:0] first;
  logic [BANKS-1:0] opener_miss;
  logic [BANKS-1:0] lapse;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        eligible[p][b] = enable && ready_q[p][b] && opener_valid_q[b] &&
            opener_q[b] != PORT_W'(p) && !lapsed_q[b];
        waiting[b][p] = turn_valid_q[p] && turn_bank_q[p] == BI_W'(b);
      end
      any_wait[b] = |waiting[b];
      opener_miss[b] = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (opener_q[b] == PORT_W'(p)) opener_miss[b] = queued_q[p][b];
      end

      // Next waiting port after the opener, in port order
      first[b] = '0;
      for (int unsigned k = NUM_PORTS; k >= 1; k--) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if ((32'(opener_q[b]) + k) % NUM_PORTS == p && waiting[b][p]) first[b] = PORT_W'(p);
        end
      end

      lapse[b] = any_wait[b] && closed_q[b] >= lapse_limit_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opener_q <= '0;
      opener_valid_q <= '0;
      lapsed_q <= '0;
      count_q <= '0;
      closed_q <= '0;
      turn_valid_q <= '0;
      turn_bank_q <= '0;
      lapse_limit_q <= '0;
    end else begin
      lapse_limit_q <= LAPSE_W'((cfg.timing.t_rp + TCK_W'(PHASES - 1)) >> PHASE_W) + PICK_LATENCY;

      for (int unsigned b = 0; b < BANKS; b++) begin
        if (row_act && row_bank == BI_W'(b)) begin
          opener_q[b] <= act_port;
          opener_valid_q[b] <= act_valid;
          lapsed_q[b] <= 1'b0;
        end else if (lapse[b]) begin
          lapsed_q[b] <= 1'b1;
        end

        // The count runs until the next ACT, so a turn that a claim or a drain
        // interrupts does not give the opener ROW_TURN more hits when it is back
        if (row_act && row_bank == BI_W'(b)) begin
          count_q[b] <= '0;
        end else if (any_wait[b] && opener_miss[b] && col_queue && col_bank == BI_W'(b)
                     && count_q[b] != '1) begin
          count_q[b] <= count_q[b] + COUNT_W'(1);
        end

        if (!any_wait[b] || bank_open[b]) begin
          closed_q[b] <= '0;
        end else if (closed_q[b] != '1) begin
          closed_q[b] <= closed_q[b] + LAPSE_W'(1);
        end
      end

      // A port keeps its turn while its miss can still go. It is granted by
      // its own ACT at the bank and given up when it lapses.
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        automatic bank_idx_t b = bank_idx_t'(turn_bank_q[p]);
        if (turn_valid_q[p]) begin
          if (!eligible[p][b] || (row_act && row_bank == b && act_valid && act_port == PORT_W'(p))
              || (lapse[b] && first[b] == PORT_W'(p))) begin
            turn_valid_q[p] <= 1'b0;
          end
        end else begin
          // Lowest bank, one whose opener also misses there first
          for (int unsigned k = BANKS; k >= 1; k--) begin
            if (eligible[p][k-1]) begin
              turn_valid_q[p] <= 1'b1;
              turn_bank_q[p]  <= BI_W'(k - 1);
            end
          end
          for (int unsigned k = BANKS; k >= 1; k--) begin
            if (eligible[p][k-1] && opener_miss[k-1]) begin
              turn_bank_q[p] <= BI_W'(k - 1);
            end
          end
        end
      end
    end
  end

  // Masks for stage 1. A bank with an aged hit is not closed, so a turn adds
  // nothing to the issue bound of an aged read.
  logic [BANKS-1:0] close_d, close_q;
  logic [BANKS-1:0][MAX_PORTS-1:0] act_block_d, act_block_q;

  always_comb begin
    close_d = '0;
    act_block_d = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      close_d[b] = enable && any_wait[b] && opener_valid_q[b] && opener_miss[b] && !aged_hit_q[b] &&
          (COUNT_W + 1)'(count_q[b]) + PICK_LEAD >= (COUNT_W + 1)'(cfg.row_turn);
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        act_block_d[b][p] = enable && any_wait[b] && first[b] != PORT_W'(p)
            && (opener_q[b] == PORT_W'(p) || waiting[b][p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_q <= '0;
      act_block_q <= '0;
    end else begin
      close_q <= close_d;
      act_block_q <= act_block_d;
    end
  end

  assign close = close_q;
  assign act_block = act_block_q;

endmodule
