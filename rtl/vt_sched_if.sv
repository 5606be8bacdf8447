// Queue entry state to the scheduler, and issued commands back to the queues
interface vt_sched_if
  import vt_pkg::*;
#(
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32,
    parameter int unsigned NUM_RANKS = 2
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;

  // Read queue entries
  logic [RQ_DEPTH-1:0]                rq_valid;
  logic [RQ_DEPTH-1:0]                rq_blocked;
  logic [RQ_DEPTH-1:0]                rq_row_hit;
  vt_line_addr_t [RQ_DEPTH-1:0]       rq_addr;
  logic [RQ_DEPTH-1:0][PORT_W-1:0]    rq_port;
  logic [RQ_DEPTH-1:0]                rq_lat;
  logic [RQ_DEPTH-1:0]                rq_aged;
  logic [RQ_DEPTH-1:0]                rq_pred_wq;
  logic [RQ_DEPTH-1:0]                rq_promote;
  logic [RQ_DEPTH-1:0][MAX_PORTS-1:0] rq_waiters;
  logic [RQ_DEPTH-1:0][TAG_W-1:0]     rq_tag;
  logic [RQ_DEPTH-1:0][RQ_DEPTH-1:0]  rq_older;

  // Write queue entries
  logic [WQ_DEPTH-1:0]                wq_valid;
  logic [WQ_DEPTH-1:0]                wq_blocked;
  logic [WQ_DEPTH-1:0]                wq_row_hit;
  vt_line_addr_t [WQ_DEPTH-1:0]       wq_addr;
  logic [WQ_DEPTH-1:0][PORT_W-1:0]    wq_port;
  logic [WQ_DEPTH-1:0]                wq_scrub;
  logic [WQ_DEPTH-1:0]                wq_aged;
  logic [WQ_DEPTH-1:0]                wq_need_rmw_rd;
  logic [WQ_DEPTH-1:0]                wq_wr_ready;
  logic [WQ_DEPTH-1:0]                wq_waits_on_read;
  logic [WQ_DEPTH-1:0]                wq_promote;
  logic [WQ_DEPTH-1:0][MAX_PORTS-1:0] wq_waiters;
  logic [WQ_DEPTH-1:0][WQ_DEPTH-1:0]  wq_older;

  // Age matrices: rq_older[i][j] is set when entry i was admitted before entry j.
  // rq_promote marks a read that a WQ entry, a latency-class read or a promoted
  // entry waits on, directly or through its chain. rq_waiters and wq_waiters
  // have a bit set for every port with a read or write waiting on the entry
  // through its chain (scrubs set none).

  // Open rows, registered, for row-hit on insert, indexed by {rank, bg, bank}
  logic [BANKS-1:0]                   bank_open;
  logic [BANKS-1:0][ROW_W-1:0]        bank_row;

  // Commands on the slots this cycle
  vt_row_slot_t                       row_issued;
  vt_col_slot_t                       col_issued;
  logic                               col_from_wq;
  logic [WQ_IDX_W-1:0]                col_wq_idx;
  logic [RQ_IDX_W-1:0]                col_rq_idx;
  logic                               col_rmw_rd;

  modport txq(
      output rq_valid, rq_blocked, rq_row_hit, rq_addr, rq_port, rq_lat, rq_aged, rq_pred_wq, rq_promote, rq_waiters, rq_tag, rq_older,
      output wq_valid, wq_blocked, wq_row_hit, wq_addr, wq_port, wq_scrub, wq_aged, wq_need_rmw_rd,
      output wq_wr_ready, wq_waits_on_read, wq_promote, wq_waiters, wq_older,
      input bank_open, bank_row, row_issued, col_issued, col_from_wq, col_wq_idx, col_rq_idx, col_rmw_rd
  );

  modport sched(
      input rq_valid, rq_blocked, rq_row_hit, rq_addr, rq_port, rq_lat, rq_aged, rq_pred_wq, rq_promote, rq_waiters, rq_tag, rq_older,
      input wq_valid, wq_blocked, wq_row_hit, wq_addr, wq_port, wq_scrub, wq_aged, wq_need_rmw_rd,
      input wq_wr_ready, wq_waits_on_read, wq_promote, wq_waiters, wq_older,
      output bank_open, bank_row, row_issued, col_issued, col_from_wq, col_wq_idx, col_rq_idx, col_rmw_rd
  );

  modport mon(
      input rq_valid, rq_blocked, rq_row_hit, rq_addr, rq_port, rq_lat, rq_aged, rq_pred_wq, rq_promote, rq_waiters, rq_tag, rq_older,
      input wq_valid, wq_blocked, wq_row_hit, wq_addr, wq_port, wq_scrub, wq_aged, wq_need_rmw_rd,
      input wq_wr_ready, wq_waits_on_read, wq_promote, wq_waiters, wq_older,
      input bank_open, bank_row, row_issued, col_issued, col_from_wq, col_wq_idx, col_rq_idx, col_rmw_rd
  );

endinterface
