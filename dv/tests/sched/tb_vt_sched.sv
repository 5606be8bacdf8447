// Flat-port wrapper around vt_sched for the scheduler and slot engine tests
module tb_vt_sched
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH = 64,
    parameter int unsigned WQ_DEPTH = 32,
    localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Configuration
    input  vt_timing_t                               timing,
    input  logic          [                     1:0] page_policy,
    input  logic          [                     5:0] wm_high,
    input  logic          [                     5:0] wm_low,
    input  logic          [                     4:0] rank_switch,
    input  logic                                     lat_en,
    input  logic          [              PORT_W-1:0] lat_port,
    input  logic          [               CYC_W-1:0] adapt_idle,
    input  logic          [                     7:0] row_turn,
    input  logic                                     timing_safe,
    // Timing-safe mode
    input  logic          [                     1:0] safe_state,
    input  logic                                     safe_start,
    input  logic                                     hold_ahead,
    input  logic          [     NUM_PORTS*BANKS-1:0] capped,
    input  logic          [                     7:0] slot_len,
    input  logic          [                     7:0] frame_slots,
    input  logic          [SAFE_SLOTS*$bits(vt_safe_slot_t)-1:0] slot_table,
    output logic                                     safe_busy,
    output logic                                     slot_err,
    // Read queue
    input  logic          [            RQ_DEPTH-1:0] rq_valid,
    input  logic          [            RQ_DEPTH-1:0] rq_blocked,
    input  logic          [            RQ_DEPTH-1:0] rq_row_hit,
    input  logic          [RQ_DEPTH*LINE_ADDR_W-1:0] rq_addr,
    input  logic          [     RQ_DEPTH*PORT_W-1:0] rq_port,
    input  logic          [            RQ_DEPTH-1:0] rq_lat,
    input  logic          [            RQ_DEPTH-1:0] rq_aged,
    input  logic          [            RQ_DEPTH-1:0] rq_pred_wq,
    input  logic          [            RQ_DEPTH-1:0] rq_promote,
    input  logic          [  RQ_DEPTH*MAX_PORTS-1:0] rq_waiters,
    input  logic          [      RQ_DEPTH*TAG_W-1:0] rq_tag,
    input  logic          [   RQ_DEPTH*RQ_DEPTH-1:0] rq_older,
    // Write queue
    input  logic          [            WQ_DEPTH-1:0] wq_valid,
    input  logic          [            WQ_DEPTH-1:0] wq_blocked,
    input  logic          [            WQ_DEPTH-1:0] wq_row_hit,
    input  logic          [WQ_DEPTH*LINE_ADDR_W-1:0] wq_addr,
    input  logic          [     WQ_DEPTH*PORT_W-1:0] wq_port,
    input  logic          [            WQ_DEPTH-1:0] wq_scrub,
    input  logic          [            WQ_DEPTH-1:0] wq_aged,
    input  logic          [            WQ_DEPTH-1:0] wq_need_rmw_rd,
    input  logic          [            WQ_DEPTH-1:0] wq_wr_ready,
    input  logic          [            WQ_DEPTH-1:0] wq_waits_on_read,
    input  logic          [            WQ_DEPTH-1:0] wq_promote,
    input  logic          [  WQ_DEPTH*MAX_PORTS-1:0] wq_waiters,
    input  logic          [   WQ_DEPTH*WQ_DEPTH-1:0] wq_older,
    // Maintenance owners
    input  vt_maint_req_t                            abo_req,
    input  vt_maint_req_t                            ref_req,
    input  logic                                     ref_urgent,
    input  vt_maint_req_t                            tbl_req,
    input  vt_maint_req_t                            pwr_req,
    input  logic          [           NUM_RANKS-1:0] abo_block_act,
    input  logic          [           NUM_RANKS-1:0] abo_close,
    input  logic          [           NUM_RANKS-1:0] ref_block_act,
    input  logic          [           NUM_RANKS-1:0] ref_close,
    input  logic          [           NUM_RANKS-1:0] tbl_block_act,
    input  logic          [           NUM_RANKS-1:0] tbl_close,
    input  logic          [           NUM_RANKS-1:0] pwr_block_act,
    input  logic          [           NUM_RANKS-1:0] pwr_close,
    input  logic                                     abo_col_allow,
    // Ranks whose alert drain window has ended, so that benches leaving it at 0 are unaffected
    input  logic          [           NUM_RANKS-1:0] abo_col_stop,
    input  logic          [           NUM_PORTS-1:0] act_hold,
    // Ports that keep a token due while act_hold holds them, so that benches leaving it at 0
    // give a port a token exactly when it is not held
    input  logic          [           NUM_PORTS-1:0] token_kept,
    input  logic                                     credit_return,
    // Slots and reports
    output logic                                     row_valid,
    output logic          [                     3:0] row_cmd,
    output logic          [              RANK_W-1:0] row_rank,
    output logic          [                BG_W-1:0] row_bg,
    output logic          [                BA_W-1:0] row_bank,
    output logic          [               ROW_W-1:0] row_addr,
    output logic          [             PHASE_W-1:0] row_phase,
    output logic                                     col_valid,
    output logic          [                     1:0] col_cmd,
    output logic          [              RANK_W-1:0] col_rank,
    output logic          [                BG_W-1:0] col_bg,
    output logic          [                BA_W-1:0] col_bank,
    output logic          [          COL_ADDR_W-1:0] col_addr,
    output logic          [             PHASE_W-1:0] col_phase,
    output logic                                     col_from_wq,
    output logic          [            WQ_IDX_W-1:0] col_wq_idx,
    output logic          [            RQ_IDX_W-1:0] col_rq_idx,
    output logic                                     col_rmw_rd,
    output logic          [               BANKS-1:0] bank_open,
    output logic          [         BANKS*ROW_W-1:0] bank_row,
    output logic                                     act_valid,
    output logic          [              PORT_W-1:0] act_port,
    output logic                                     rd_push,
    output vt_rdtag_t                                rd_tag,
    output logic          [           NUM_RANKS-1:0] rank_closed,
    output logic          [           NUM_RANKS-1:0] rank_demand,
    output logic          [           NUM_RANKS-1:0] rank_busy,
    output logic          [               BANKS-1:0] lat_bank,
    output logic          [               BANKS-1:0] lat_left
);

  vt_cfg_t cfg;
  vt_row_slot_t row_slot;
  vt_col_slot_t col_slot;

  vt_sched_if #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(NUM_RANKS)
  ) q ();
  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint ();
  vt_act_if #(.NUM_PORTS(NUM_PORTS)) act ();
  vt_rdtag_if rdtag ();

  always_comb begin
    cfg = '0;
    cfg.timing = timing;
    cfg.page_policy = vt_page_policy_e'(page_policy);
    cfg.wm_high = wm_high;
    cfg.wm_low = wm_low;
    cfg.rank_switch = rank_switch;
    cfg.lat_en = lat_en;
    cfg.lat_port = lat_port;
    cfg.adapt_idle_cyc = adapt_idle;
    cfg.row_turn = row_turn;
    cfg.timing_safe = timing_safe;
    cfg.safe.slot_len = slot_len;
    cfg.safe.frame_slots = frame_slots;
    cfg.safe.slot = slot_table;
  end

  assign q.rq_valid = rq_valid;
  assign q.rq_blocked = rq_blocked;
  assign q.rq_row_hit = rq_row_hit;
  assign q.rq_addr = rq_addr;
  assign q.rq_port = rq_port;
  assign q.rq_lat = rq_lat;
  assign q.rq_aged = rq_aged;
  assign q.rq_pred_wq = rq_pred_wq;
  assign q.rq_promote = rq_promote;
  assign q.rq_waiters = rq_waiters;
  assign q.rq_tag = rq_tag;
  assign q.rq_older = rq_older;
  assign q.wq_valid = wq_valid;
  assign q.wq_blocked = wq_blocked;
  assign q.wq_row_hit = wq_row_hit;
  assign q.wq_addr = wq_addr;
  assign q.wq_port = wq_port;
  assign q.wq_scrub = wq_scrub;
  assign q.wq_aged = wq_aged;
  assign q.wq_need_rmw_rd = wq_need_rmw_rd;
  assign q.wq_wr_ready = wq_wr_ready;
  assign q.wq_waits_on_read = wq_waits_on_read;
  assign q.wq_promote = wq_promote;
  assign q.wq_waiters = wq_waiters;
  assign q.wq_older = wq_older;

  assign maint.abo_req = abo_req;
  assign maint.ref_req = ref_req;
  assign maint.ref_urgent = ref_urgent;
  assign maint.tbl_req = tbl_req;
  assign maint.pwr_req = pwr_req;
  assign maint.abo_block_act = abo_block_act;
  assign maint.abo_close = abo_close;
  assign maint.ref_block_act = ref_block_act;
  assign maint.ref_close = ref_close;
  assign maint.tbl_block_act = tbl_block_act;
  assign maint.tbl_close = tbl_close;
  assign maint.pwr_block_act = pwr_block_act;
  assign maint.pwr_close = pwr_close;
  assign maint.abo_col_allow = abo_col_allow;
  assign maint.abo_col_drive = ~abo_col_stop;
  assign act.act_hold = act_hold;
  assign act.act_token = ~act_hold | token_kept;
  assign rdtag.credit_return = credit_return;

  vt_safe_if #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS)
  ) safe ();

  assign safe.state = vt_safe_state_e'(safe_state);
  assign safe.start = safe_start;
  assign safe.hold_ahead = hold_ahead;
  assign safe.capped = capped;
  assign safe_busy = safe.busy;
  assign slot_err = safe.slot_err;

  vt_sched #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .q(q.sched),
      .maint(maint.sched),
      .act(act.sched),
      .rdtag(rdtag.sched),
      .safe(safe.sched),
      .row_cmd(row_slot),
      .col_cmd(col_slot)
  );

  assign row_valid = row_slot.valid;
  assign row_cmd = row_slot.cmd;
  assign row_rank = row_slot.rank;
  assign row_bg = row_slot.bg;
  assign row_bank = row_slot.bank;
  assign row_addr = row_slot.addr;
  assign row_phase = row_slot.phase;
  assign col_valid = col_slot.valid;
  assign col_cmd = col_slot.cmd;
  assign col_rank = col_slot.rank;
  assign col_bg = col_slot.bg;
  assign col_bank = col_slot.bank;
  assign col_addr = col_slot.addr;
  assign col_phase = col_slot.phase;
  assign col_from_wq = q.col_from_wq;
  assign col_wq_idx = q.col_wq_idx;
  assign col_rq_idx = q.col_rq_idx;
  assign col_rmw_rd = q.col_rmw_rd;
  assign bank_open = q.bank_open;
  assign bank_row = q.bank_row;
  assign act_valid = act.act_valid;
  assign act_port = act.act_port;
  assign rd_push = rdtag.push;
  assign rd_tag = rdtag.tag;
  assign rank_closed = maint.rank_closed;
  assign rank_demand = maint.rank_demand;
  assign rank_busy = maint.rank_busy;
  assign lat_bank = maint.lat_bank;
  assign lat_left = maint.lat_left;

endmodule
