// Latency-class bank reservations of one subchannel's read queue.
// Each bank has at most one reservation, held by the oldest latency-class read
// queued for it, also while that read waits on its same-line chain. Stage 1
// lets only the holder precharge or activate a reserved bank, and the holder
// opens its own row, which is the row of its whole chain. Like the bank owners,
// the pairwise bank compare gets a cycle of its own, and stage 1 sees the
// holders and reservations a cycle after the queue state they come from.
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
    // Only the source fields of the picks are used here
    input  vt_col_pick_t                                  w2_col,
    input  vt_col_pick_t                                  slot_col,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [ RQ_DEPTH-1:0]               rq_valid,
    input  logic            [ RQ_DEPTH-1:0]               rq_lat,
    input  logic            [ RQ_DEPTH-1:0][  PORT_W-1:0] rq_port,
    input  logic            [ RQ_DEPTH-1:0][RQ_DEPTH-1:0] rq_older,
    // ACT-token holds of this cycle (late) and of the previous one
    input  logic            [NUM_PORTS-1:0]               act_hold,
    input  logic            [NUM_PORTS-1:0]               act_hold_prev,
    output logic            [ RQ_DEPTH-1:0]               holder,
    output logic            [    BANKS-1:0]               reserved,
    output logic            [    BANKS-1:0]               reserved_next,
    output logic            [    BANKS-1:0]               left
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

  // A read whose column command is past stage 2 holds nothing, so its slot
  // can be reused without a stale holder flag
  always_comb begin
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic
      logic
      pend = (w2_col.valid && w2_col.src == SRC_QUEUE && !w2_col.from_wq && w2_col.idx == IDX_W'(i))
          || (slot_col.valid && slot_col.src == SRC_QUEUE && !slot_col.from_wq && slot_col.idx == IDX_W'(i));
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
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holder_q   <= '0;
      reserved_q <= '0;
      left_q     <= '0;
    end else begin
      holder_q   <= holder_d;
      reserved_q <= reserved_d;
      left_q     <= left_d;
    end
  end

  assign holder = holder_q;
  assign reserved = reserved_q;
  assign reserved_next = reserved_d;
  assign left = left_q;

endmodule
