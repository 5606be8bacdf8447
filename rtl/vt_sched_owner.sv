// Bank owners of one subchannel's read queue.
// The oldest aged read of a bank owns it. Once that read is a miss, younger
// reads of the bank get no column command or ACT, and an aged miss does not
// precharge while an older aged read still hits the open row. The pairwise
// bank compare is too deep to share a cycle with stage 1, so the results are
// registered and stage 1 applies them a cycle later.
// The module also keeps the row turns. We remember which port's read opened
// each bank's row and count the row's column commands while another port's
// miss waits there, and mark each entry as of that port or of another one.
module vt_sched_owner
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH = 64,
    localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic          [ RQ_DEPTH-1:0]               rq_valid,
    input  logic          [ RQ_DEPTH-1:0]               rq_aged,
    input  logic          [ RQ_DEPTH-1:0]               rq_row_hit,
    // verilator lint_off UNUSEDSIGNAL
    // Only the bank fields of each address are used here
    input  vt_line_addr_t [ RQ_DEPTH-1:0]               rq_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [ RQ_DEPTH-1:0][  PORT_W-1:0] rq_port,
    input  logic          [ RQ_DEPTH-1:0][RQ_DEPTH-1:0] rq_older,
    // ACT-token holds of the previous cycle
    input  logic          [NUM_PORTS-1:0]               act_hold,
    // Slot registers and the port of a read's ACT in the row slot
    // verilator lint_off UNUSEDSIGNAL
    // Only the command and bank fields are used here
    input  vt_row_pick_t                                slot_row,
    input  vt_col_pick_t                                slot_col,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                        act_open,
    input  logic          [   PORT_W-1:0]               act_port,
    // Banks where another port's miss waited in the previous cycle
    input  logic          [    BANKS-1:0]               turn_wait,
    output logic          [ RQ_DEPTH-1:0]               behind_miss,
    output logic          [ RQ_DEPTH-1:0]               behind_hit,
    output logic          [    BANKS-1:0]               owned,
    output logic          [ RQ_DEPTH-1:0]               row_own,
    output logic          [ RQ_DEPTH-1:0]               row_other,
    output logic          [    BANKS-1:0]               turn_due
);

  localparam int unsigned BI_W = $clog2(BANKS);
  typedef logic [BI_W-1:0] bank_idx_t;

  logic [MAX_PORTS-1:0] hold;

  assign hold = MAX_PORTS'(act_hold);

  // A read whose port has no ACT token owns nothing, so a throttled port
  // cannot stop another port's hits
  logic [RQ_DEPTH-1:0] aged_miss;
  logic [RQ_DEPTH-1:0] aged_hit;
  logic [RQ_DEPTH-1:0] behind_miss_d, behind_miss_q;
  logic [RQ_DEPTH-1:0] behind_hit_d, behind_hit_q;
  logic [RQ_DEPTH-1:0][RQ_DEPTH-1:0] same_bank;
  logic [BANKS-1:0] owned_d, owned_q;

  always_comb begin
    owned_d = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      aged_miss[i] = rq_valid[i] && rq_aged[i] && !rq_row_hit[i] && !port_held(hold, rq_port[i]);
      aged_hit[i]  = rq_valid[i] && rq_aged[i] && rq_row_hit[i];
      if (aged_miss[i]) owned_d[bank_idx_t'(bank_of(rq_addr[i]))] = 1'b1;
    end

    // One compare per pair, mirrored
    same_bank = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        same_bank[i][j] = bank_idx_t'(bank_of(rq_addr[i])) == bank_idx_t'(bank_of(rq_addr[j]));
        same_bank[j][i] = same_bank[i][j];
      end
    end

    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      behind_miss_d[i] = 1'b0;
      behind_hit_d[i]  = 1'b0;
      for (int unsigned j = 0; j < RQ_DEPTH; j++) begin
        if (j != i && same_bank[i][j] && rq_older[j][i]) begin
          if (aged_miss[j]) behind_miss_d[i] = 1'b1;
          if (aged_hit[j]) behind_hit_d[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_miss_q <= '0;
      behind_hit_q <= '0;
      owned_q <= '0;
    end else begin
      behind_miss_q <= behind_miss_d;
      behind_hit_q <= behind_hit_d;
      owned_q <= owned_d;
    end
  end

  // Row openers and column commands served while another port waits
  logic [BANKS-1:0][PORT_W-1:0] opener_q;
  logic [BANKS-1:0] opener_valid_q;
  logic [BANKS-1:0][ROW_TURN_W-1:0] served_q;
  logic [RQ_DEPTH-1:0] row_own_q;
  logic [RQ_DEPTH-1:0] row_other_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opener_q <= '0;
      opener_valid_q <= '0;
      served_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        automatic
        logic
        col_here = slot_col.valid && slot_col.cmd != COL_MRR
            && bank_idx_t'({slot_col.rank, slot_col.bg, slot_col.bank}) == bank_idx_t'(b);
        if (slot_row.cmd == ROW_ACT && row_touches(slot_row, vt_bank_idx_t'(b))) begin
          opener_q[b] <= act_port;
          opener_valid_q[b] <= act_open;
          served_q[b] <= '0;
        end else if (!turn_wait[b]) begin
          served_q[b] <= '0;
        end else if (col_here && served_q[b] != ROW_TURN_W'(ROW_TURN_HITS)) begin
          served_q[b] <= served_q[b] + ROW_TURN_W'(1);
        end
      end
    end
  end

  // Entry against its bank's opener
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_own_q   <= '0;
      row_other_q <= '0;
    end else begin
      for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
        automatic bank_idx_t b = bank_idx_t'(bank_of(rq_addr[i]));
        row_own_q[i]   <= opener_valid_q[b] && rq_port[i] == opener_q[b];
        row_other_q[i] <= opener_valid_q[b] && rq_port[i] != opener_q[b];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      turn_due[b] = served_q[b] == ROW_TURN_W'(ROW_TURN_HITS);
    end
  end

  assign row_own = row_own_q;
  assign row_other = row_other_q;
  assign behind_miss = behind_miss_q;
  assign behind_hit = behind_hit_q;
  assign owned = owned_q;

endmodule
