// Flat-port wrapper around vt_txq for the unit testbench
module tb_vt_txq
  import vt_pkg::*;
#(
    parameter  int unsigned RQ_DEPTH  = 8,
    parameter  int unsigned WQ_DEPTH  = 4,
    parameter  int unsigned NUM_RANKS = 1,
    localparam int unsigned BANKS     = NUM_RANKS * BANKS_PER_RANK
) (
    input logic clk,
    input logic rst_n,

    // configuration
    input logic [CYC_W-1:0] age_cap_cyc,
    input logic [CYC_W-1:0] wr_age_cap_cyc,
    input logic [      3:0] phy_wrlat,

    // admission
    input  logic                   admit_valid,
    input  logic [     PORT_W-1:0] admit_port,
    input  logic                   admit_write,
    input  logic                   admit_partial,
    input  logic                   admit_scrub,
    input  logic                   admit_lat,
    input  logic [LINE_ADDR_W-1:0] admit_addr,
    input  logic [      TAG_W-1:0] admit_tag,
    input  logic [     LINE_W-1:0] admit_data,
    input  logic [ LINE_BYTES-1:0] admit_strb,
    output logic [     RQ_IDX_W:0] rq_free,
    output logic [     WQ_IDX_W:0] wq_free,
    output logic                   rq_release,
    output logic [     PORT_W-1:0] rq_release_port,
    output logic                   wq_release,
    output logic [     PORT_W-1:0] wq_release_port,
    output logic                   wq_release_scrub,

    // queue state
    output logic [            RQ_DEPTH-1:0] rq_valid,
    output logic [            RQ_DEPTH-1:0] rq_blocked,
    output logic [            RQ_DEPTH-1:0] rq_row_hit,
    output logic [            RQ_DEPTH-1:0] rq_aged,
    output logic [            RQ_DEPTH-1:0] rq_pred_wq,
    output logic [            RQ_DEPTH-1:0] rq_promote,
    output logic [  RQ_DEPTH*MAX_PORTS-1:0] rq_waiters,
    output logic [      RQ_DEPTH*TAG_W-1:0] rq_tag,
    output logic [RQ_DEPTH*LINE_ADDR_W-1:0] rq_addr,
    output logic [     RQ_DEPTH*PORT_W-1:0] rq_port,
    output logic [            RQ_DEPTH-1:0] rq_lat,
    output logic [   RQ_DEPTH*RQ_DEPTH-1:0] rq_older,
    output logic [            WQ_DEPTH-1:0] wq_valid,
    output logic [            WQ_DEPTH-1:0] wq_blocked,
    output logic [            WQ_DEPTH-1:0] wq_row_hit,
    output logic [            WQ_DEPTH-1:0] wq_aged,
    output logic [            WQ_DEPTH-1:0] wq_need_rmw_rd,
    output logic [            WQ_DEPTH-1:0] wq_wr_ready,
    output logic [            WQ_DEPTH-1:0] wq_waits_on_read,
    output logic [            WQ_DEPTH-1:0] wq_promote,
    output logic [      WQ_DEPTH*TAG_W-1:0] wq_tag,
    output logic [WQ_DEPTH*LINE_ADDR_W-1:0] wq_addr,
    output logic [     WQ_DEPTH*PORT_W-1:0] wq_port,
    output logic [            WQ_DEPTH-1:0] wq_scrub,
    output logic [  WQ_DEPTH*MAX_PORTS-1:0] wq_waiters,
    output logic [   WQ_DEPTH*WQ_DEPTH-1:0] wq_older,

    // banks and commands
    input logic [      BANKS-1:0] bank_open,
    input logic [BANKS*ROW_W-1:0] bank_row,
    input logic                   row_valid,
    input logic [            3:0] row_cmd,
    input logic [     RANK_W-1:0] row_rank,
    input logic [       BG_W-1:0] row_bg,
    input logic [       BA_W-1:0] row_bank,
    input logic [      ROW_W-1:0] row_addr,
    input logic                   col_valid,
    input logic [            1:0] col_cmd,
    input logic                   col_from_wq,
    input logic [   WQ_IDX_W-1:0] col_wq_idx,
    input logic [   RQ_IDX_W-1:0] col_rq_idx,
    input logic                   col_rmw_rd,

    // merge and commit
    input  logic                merge_valid,
    input  logic [WQ_IDX_W-1:0] merge_wq_idx,
    input  logic [  LINE_W-1:0] merge_data,
    input  logic [         1:0] merge_status,
    output logic                commit_valid,
    output logic [  PORT_W-1:0] commit_port,
    output logic [   TAG_W-1:0] commit_tag,
    output logic                commit_err,

    // write data
    output logic              wdb_valid,
    output logic [LINE_W-1:0] wdb_data
);

  vt_cfg_t cfg;

  always_comb begin
    cfg                = '0;
    cfg.age_cap_cyc    = age_cap_cyc;
    cfg.wr_age_cap_cyc = wr_age_cap_cyc;
    cfg.phy_wrlat      = phy_wrlat;
  end

  vt_admit_if admit ();
  vt_sched_if #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(NUM_RANKS)
  ) sched ();
  vt_merge_if merge ();
  vt_wcommit_if wcommit ();

  // admission
  assign admit.valid         = admit_valid;
  assign admit.req.port      = admit_port;
  assign admit.req.write     = admit_write;
  assign admit.req.partial   = admit_partial;
  assign admit.req.scrub     = admit_scrub;
  assign admit.req.lat_class = admit_lat;
  assign admit.req.addr      = admit_addr;
  assign admit.req.tag       = admit_tag;
  assign admit.data          = admit_data;
  assign admit.strb          = admit_strb;
  assign rq_free             = admit.rq_free;
  assign wq_free             = admit.wq_free;
  assign rq_release          = admit.rq_release;
  assign rq_release_port     = admit.rq_release_port;
  assign wq_release          = admit.wq_release;
  assign wq_release_port     = admit.wq_release_port;
  assign wq_release_scrub    = admit.wq_release_scrub;

  // queue state
  assign rq_valid            = sched.rq_valid;
  assign rq_blocked          = sched.rq_blocked;
  assign rq_row_hit          = sched.rq_row_hit;
  assign rq_aged             = sched.rq_aged;
  assign rq_pred_wq          = sched.rq_pred_wq;
  assign rq_promote          = sched.rq_promote;
  assign rq_waiters          = sched.rq_waiters;
  assign rq_older            = sched.rq_older;
  assign rq_addr             = sched.rq_addr;
  assign rq_port             = sched.rq_port;
  assign rq_lat              = sched.rq_lat;
  assign wq_valid            = sched.wq_valid;
  assign wq_blocked          = sched.wq_blocked;
  assign wq_row_hit          = sched.wq_row_hit;
  assign wq_aged             = sched.wq_aged;
  assign wq_need_rmw_rd      = sched.wq_need_rmw_rd;
  assign wq_wr_ready         = sched.wq_wr_ready;
  assign wq_waits_on_read    = sched.wq_waits_on_read;
  assign wq_promote          = sched.wq_promote;
  assign wq_older            = sched.wq_older;
  assign wq_addr             = sched.wq_addr;
  assign wq_port             = sched.wq_port;
  assign wq_scrub            = sched.wq_scrub;
  assign wq_waiters          = sched.wq_waiters;

  // banks and commands
  assign sched.bank_open     = bank_open;
  assign sched.bank_row      = bank_row;

  always_comb begin
    sched.row_issued       = '0;
    sched.row_issued.valid = row_valid;
    sched.row_issued.cmd   = vt_row_cmd_e'(row_cmd);
    sched.row_issued.rank  = row_rank;
    sched.row_issued.bg    = row_bg;
    sched.row_issued.bank  = row_bank;
    sched.row_issued.addr  = row_addr;
    sched.col_issued       = '0;
    sched.col_issued.valid = col_valid;
    sched.col_issued.cmd   = vt_col_cmd_e'(col_cmd);
  end

  assign sched.col_from_wq = col_from_wq;
  assign sched.col_wq_idx  = col_wq_idx;
  assign sched.col_rq_idx  = col_rq_idx;
  assign sched.col_rmw_rd  = col_rmw_rd;

  // merge and commit
  assign merge.valid       = merge_valid;
  assign merge.wq_idx      = merge_wq_idx;
  assign merge.data        = merge_data;
  assign merge.status      = vt_ecc_status_e'(merge_status);
  assign commit_valid      = wcommit.valid;
  assign commit_port       = wcommit.port;
  assign commit_tag        = wcommit.tag;
  assign commit_err        = wcommit.err;

  // The scheduler never sees WQ tags; the testbench takes them from the entries to name them.
  assign rq_tag            = sched.rq_tag;
  assign wq_tag            = u_dut.wq_tag_q;

  vt_txq #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .admit    (admit.txq),
      .sched    (sched.txq),
      .merge    (merge.txq),
      .wcommit  (wcommit.txq),
      .wdb_valid(wdb_valid),
      .wdb_data (wdb_data)
  );

endmodule
