// Maintenance owners and the scheduler's row and column slots
interface vt_maint_if
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_RANKS  = 2,
    localparam int unsigned SB_INDICES = 1 << BA_W
);

  // Requests, by priority: ABO recovery, urgent refresh, table, power, refresh.
  // An owner holds valid until its command appears on row_issued or col_issued
  // (same command and rank) and drops it in that cycle; the scheduler never
  // issues one request twice. A request that needs closed banks is raised only
  // after the owner's claim is in place and rank_closed is seen. While
  // commit_hold is set the refresh, table and power owners drop their requests,
  // except a PDX that a rank needs to close its banks or to take its RFMs.
  // An urgent REFsb request without a claim on its rank is a catch-up REFsb
  // after alert back-off. The scheduler blocks ACTs of that rank only once the
  // REFsb's own timing is within its look-ahead, and closes the banks of the
  // request's bank index one by one instead of the whole rank.
  vt_maint_req_t         abo_req;
  vt_maint_req_t         ref_req;
  logic                  ref_urgent;
  vt_maint_req_t         tbl_req;
  vt_maint_req_t         pwr_req;

  // Rank claims: no new ACT, then close every bank
  logic [NUM_RANKS-1:0]  abo_block_act;
  logic [NUM_RANKS-1:0]  abo_close;
  logic [NUM_RANKS-1:0]  ref_block_act;
  logic [NUM_RANKS-1:0]  ref_close;
  logic [NUM_RANKS-1:0]  tbl_block_act;
  logic [NUM_RANKS-1:0]  tbl_close;
  logic [NUM_RANKS-1:0]  pwr_block_act;
  logic [NUM_RANKS-1:0]  pwr_close;

  // Timing commit under way: refresh, table and power entry requests wait
  logic                  commit_hold;

  // Column drain window after an alert, then column candidates of claimed ranks are masked
  logic                  abo_col_allow;
  // Ranks whose column commands may still go out in the cycle after the slot register takes them
  logic [NUM_RANKS-1:0]  abo_col_drive;

  // Scheduler state for the owners. rank_closed may lag a claim by up to four
  // cycles while commands picked before the claim drain; owners ignore it for
  // four cycles after raising a claim.
  vt_row_slot_t          row_issued;
  vt_col_slot_t          col_issued;
  logic [NUM_RANKS-1:0]  rank_closed;
  logic [NUM_RANKS-1:0]  rank_demand;
  logic [NUM_RANKS-1:0]  rank_busy;

  // Bank indices of each rank on which a queued latency-class read holds its bank
  logic [NUM_RANKS-1:0][SB_INDICES-1:0] lat_wait;
  // Ranks with any bit of lat_wait set, from a flop of its own
  logic [NUM_RANKS-1:0]                 lat_any;
  // Reserved banks ({bg, bank} within the rank), and banks whose holder of the
  // previous cycle no longer holds them. Both are flops.
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] lat_bank;
  logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] lat_left;

  modport refm(
      output abo_req, ref_req, ref_urgent, abo_block_act, abo_close, ref_block_act, ref_close, abo_col_allow,
      output abo_col_drive,
      input commit_hold, row_issued, col_issued, rank_closed, rank_demand, rank_busy, lat_wait, lat_any,
      input lat_bank, lat_left
  );

  modport init(
      output tbl_req, tbl_block_act, tbl_close, commit_hold,
      input row_issued, col_issued, rank_closed, rank_demand, rank_busy
  );

  modport pwr(
      output pwr_req, pwr_block_act, pwr_close,
      input commit_hold, tbl_close, row_issued, col_issued, rank_closed, rank_demand, rank_busy
  );

  modport sched(
      input abo_req, ref_req, ref_urgent, tbl_req, pwr_req,
      input abo_block_act, abo_close, ref_block_act, ref_close, tbl_block_act, tbl_close, pwr_block_act, pwr_close,
      input abo_col_allow, abo_col_drive,
      output row_issued, col_issued, rank_closed, rank_demand, rank_busy, lat_wait, lat_any, lat_bank, lat_left
  );

  // Scheduler stage 1, which drives only the latency-class holds
  modport sched_maint(
      input abo_req, ref_req, ref_urgent, tbl_req, pwr_req,
      input abo_block_act, abo_close, ref_block_act, ref_close, tbl_block_act, tbl_close, pwr_block_act, pwr_close,
      input abo_col_allow, row_issued,
      output lat_wait, lat_any, lat_bank, lat_left
  );

  modport subch(
      input tbl_req, tbl_block_act, tbl_close, commit_hold,
      output abo_req, ref_req, ref_urgent, pwr_req,
      output abo_block_act, abo_close, ref_block_act, ref_close, pwr_block_act, pwr_close,
      output abo_col_allow, row_issued, col_issued, rank_closed, rank_demand, rank_busy, lat_wait
  );

  modport mon(
      input abo_req, ref_req, ref_urgent, tbl_req, pwr_req,
      input abo_block_act, abo_close, ref_block_act, ref_close, tbl_block_act, tbl_close, pwr_block_act, pwr_close,
      input abo_col_allow, abo_col_drive, commit_hold, row_issued, col_issued, rank_closed, rank_demand, rank_busy,
      input lat_wait, lat_any, lat_bank, lat_left
  );

endinterface
