// Latency-class bank reservations of one subchannel's read queue.
// Each bank has at most one reservation, held by the oldest latency-class read
// queued for it, also while that read waits on its same-line chain. Stage 1
// lets only the holder precharge or activate a reserved bank, and the holder
// opens its own row, which is the row of its whole chain. Like the bank owners,
// the pairwise bank compare gets a cycle of its own, and stage 1 sees the
// holders and reservations a cycle after the queue state they come from. We also
// mark the banks whose holder misses or waits on its chain at the open row, and
// the reads younger than a holder whose chain has a write ready, so that stage 1
// can let that chain go first.
module vt_sched_resv
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH = 64,
    localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the latency-class fields are used here
    input  vt_pkg::vt_cfg_t                               cfg,
    // Only the bank fields of each address are used here
    input  vt_line_addr_t   [ RQ_DEPTH-1:0]               rq_addr,
    // Only the source fields of the slot column are used here
    input  vt_col_pick_t                                  slot_col,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [ RQ_DEPTH-1:0]               rq_valid,
    input  logic            [ RQ_DEPTH-1:0]               rq_blocked,
    input  logic            [ RQ_DEPTH-1:0]               rq_row_hit,
    input  logic            [ RQ_DEPTH-1:0]               rq_lat,
    input  logic            [ RQ_DEPTH-1:0][  PORT_W-1:0] rq_port,
    input  logic            [ RQ_DEPTH-1:0][RQ_DEPTH-1:0] rq_older,
    // ACT-token holds of this cycle (late) and of the previous one
    input  logic            [NUM_PORTS-1:0]               act_hold,
    input  logic            [NUM_PORTS-1:0]               act_hold_prev,
    // Banks with a promoted write ready at the open row, a cycle late
    input  logic            [    BANKS-1:0]               chain_write,
    output logic            [ RQ_DEPTH-1:0]               holder,
    output logic            [    BANKS-1:0]               reserved,
    output logic            [    BANKS-1:0]               reserved_next,
    output logic            [    BANKS-1:0]               left,
    output logic            [    BANKS-1:0]               chain_open,
    output logic            [    BANKS-1:0]               holder_miss,
    output logic            [ RQ_DEPTH-1:0]               behind_chain
);

  localparam int unsigned BI_W = $clog2(BANKS);
  typedef logic [BI_W-1:0] bank_idx_t;

  logic [MAX_PORTS-1:0] hold;
  logic [MAX_PORTS-1:0] hold_prev;
  logic lat_held;

  assign hold = MAX_PORTS'(act_hold);
  assign hold_prev = MAX_PORTS'(act_hold_prev);
  assign lat_held = port_held(hold, cfg.lat_port);

  logic [RQ_DEPTH-1:0] candidate;
  logic [RQ_DEPTH-1:0] on_lat_port;
  logic [RQ_DEPTH-1:0] oldest_d;
  logic [RQ_DEPTH-1:0] holder_d, holder_q;
  logic [RQ_DEPTH-1:0][RQ_DEPTH-1:0] same_bank;
  logic [BANKS-1:0] lat_first;
  logic [BANKS-1:0] moved_first;
  logic [BANKS-1:0] reserved_d, reserved_q;
  logic [BANKS-1:0] left_d, left_q;
  logic [BANKS-1:0] chain_open_d, chain_open_q;
  logic [BANKS-1:0] holder_miss_d, holder_miss_q;
  logic [RQ_DEPTH-1:0] write_wait_d, write_wait_q;

  // A read whose RD is on the command slot holds nothing, so its slot can be
  // reused without a stale holder flag. A read that stage 2 has picked still
  // holds, because stage 3 may drop its RD and the next holder must not close
  // the row meanwhile.
  always_comb begin
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic
      logic
      pend = slot_col.valid && slot_col.src == SRC_QUEUE && !slot_col.from_wq && slot_col.idx == IDX_W'(i);
      candidate[i]   = cfg.lat_en && rq_valid[i] && rq_lat[i] && !pend;
      on_lat_port[i] = rq_port[i] == cfg.lat_port;
    end

    // One compare per pair, mirrored
    same_bank = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      for (int unsigned j = 0; j < i; j++) begin
        same_bank[i][j] = bank_idx_t'(bank_of(rq_addr[i])) == bank_idx_t'(bank_of(rq_addr[j]));
        same_bank[j][i] = same_bank[i][j];
      end
    end

    // Oldest latency-class read of each bank
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      oldest_d[i] = candidate[i];
      for (int unsigned j = 0; j < RQ_DEPTH; j++) begin
        if (j != i && candidate[j] && same_bank[i][j] && rq_older[j][i]) oldest_d[i] = 1'b0;
      end
    end

    // A read keeps its class after LAT_PORT moves, and its reservation follows
    // its own port's token. Only the former port's reads take the previous
    // cycle's hold, which keeps the late hold off the wide OR.
    lat_first   = '0;
    moved_first = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic bank_idx_t b = bank_idx_t'(bank_of(rq_addr[i]));
      if (oldest_d[i] && on_lat_port[i]) lat_first[b] = 1'b1;
      if (oldest_d[i] && !on_lat_port[i] && !port_held(hold_prev, rq_port[i]))
        moved_first[b] = 1'b1;
      holder_d[i] = oldest_d[i] && (on_lat_port[i] ? !lat_held : !port_held(hold_prev, rq_port[i]));
    end
    reserved_d = moved_first | (lat_held ? '0 : lat_first);

    // Holders that do not hold in the next cycle
    left_d = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      if (holder_q[i] && !holder_d[i]) left_d[bank_idx_t'(bank_of(rq_addr[i]))] = 1'b1;
    end

    // Holders that miss, and holders waiting on their chain at the open row
    chain_open_d  = '0;
    holder_miss_d = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic bank_idx_t b = bank_idx_t'(bank_of(rq_addr[i]));
      if (holder_d[i] && rq_blocked[i] && rq_row_hit[i]) chain_open_d[b] = 1'b1;
      if (holder_d[i] && !rq_row_hit[i]) holder_miss_d[b] = 1'b1;
      write_wait_d[i] = holder_d[i] && rq_blocked[i] && rq_row_hit[i] && chain_write[b];
    end
  end

  // A write of a holder's chain takes the holder's age in the pick, so the
  // reads younger than the holder wait for it. The age compare uses this
  // cycle's matrix, because a read queued in this cycle is younger than every
  // holder and would otherwise get one pick ahead of the write.
  always_comb begin
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      behind_chain[i] = 1'b0;
      for (int unsigned k = 0; k < RQ_DEPTH; k++) begin
        if (k != i && write_wait_q[k] && rq_older[k][i]) behind_chain[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holder_q      <= '0;
      reserved_q    <= '0;
      left_q        <= '0;
      chain_open_q  <= '0;
      holder_miss_q <= '0;
      write_wait_q  <= '0;
    end else begin
      holder_q      <= holder_d;
      reserved_q    <= reserved_d;
      left_q        <= left_d;
      chain_open_q  <= chain_open_d;
      holder_miss_q <= holder_miss_d;
      write_wait_q  <= write_wait_d;
    end
  end

  assign holder = holder_q;
  assign reserved = reserved_q;
  assign reserved_next = reserved_d;
  assign left = left_q;
  assign chain_open = chain_open_q;
  assign holder_miss = holder_miss_q;

endmodule
