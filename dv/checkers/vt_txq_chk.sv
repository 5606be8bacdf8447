// Chain, occupancy and handshake checks on vt_txq
module vt_txq_chk
  import vt_pkg::*;
#(
    parameter  int unsigned RQ_DEPTH = 64,
    parameter  int unsigned WQ_DEPTH = 32,
    localparam int unsigned RQ_W     = $clog2(RQ_DEPTH),
    localparam int unsigned WQ_W     = $clog2(WQ_DEPTH),
    localparam int unsigned PTR_W    = RQ_W > WQ_W ? RQ_W : WQ_W,
    localparam int unsigned STATE_W  = 3
) (
    input logic clk,
    input logic rst_n,

    // entries
    input logic [RQ_DEPTH-1:0]              rq_valid,
    input logic [RQ_DEPTH-1:0]              rq_pred_valid,
    input logic [RQ_DEPTH-1:0]              rq_pred_wq,
    input logic [RQ_DEPTH-1:0][  PTR_W-1:0] rq_pred_idx,
    input logic [RQ_DEPTH-1:0]              rq_tail,
    input logic [WQ_DEPTH-1:0][STATE_W-1:0] wq_state,
    input logic [WQ_DEPTH-1:0]              wq_pending,
    input logic [WQ_DEPTH-1:0]              wq_pred_valid,
    input logic [WQ_DEPTH-1:0]              wq_pred_wq,
    input logic [WQ_DEPTH-1:0][  PTR_W-1:0] wq_pred_idx,
    input logic [WQ_DEPTH-1:0]              wq_tail,
    input logic [WQ_DEPTH-1:0]              wq_partial,
    input logic [WQ_DEPTH-1:0]              wq_scrub,

    // insert
    input logic                ins_rq,
    input logic                ins_wq,
    input logic [RQ_DEPTH-1:0] rq_match,
    input logic [WQ_DEPTH-1:0] wq_match,
    input logic [  RQ_IDX_W:0] rq_free_count,
    input logic [  WQ_IDX_W:0] wq_free_count,
    input logic                rq_release_report,
    input logic                wq_release_report,

    // events
    input logic [RQ_DEPTH-1:0] rq_issue,
    input logic [WQ_DEPTH-1:0] wq_rmw_issue,
    input logic [WQ_DEPTH-1:0] wq_wr_issue,
    input logic [WQ_DEPTH-1:0] merge_hit,
    input logic [WQ_DEPTH-1:0] wq_readout,
    input logic [WQ_DEPTH-1:0] wq_release,
    input logic                col_valid,
    input logic                col_rd,
    input logic                col_rmw_rd,
    input logic                col_wr
);

  // Mirrors the write-queue state encoding of vt_txq
  localparam logic [STATE_W-1:0] WQ_FREE = 3'd0;
  localparam logic [STATE_W-1:0] WQ_FIRST = 3'd1;
  localparam logic [STATE_W-1:0] WQ_RMW = 3'd2;
  localparam logic [STATE_W-1:0] WQ_MERGED = 3'd3;
  localparam logic [STATE_W-1:0] WQ_WR_SENT = 3'd4;

  // Every predecessor pointer names a live entry that has not left its chain
  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq
    logic pred_live;

    assign pred_live = rq_pred_wq[i] ? wq_pending[WQ_W'(rq_pred_idx[i])]
        : rq_valid[RQ_W'(rq_pred_idx[i])] && RQ_W'(rq_pred_idx[i]) != RQ_W'(i);

    assert property (@(posedge clk) !rst_n || !(rq_valid[i] && rq_pred_valid[i]) || pred_live);
    assert property (@(posedge clk) !rst_n || rq_valid[i] || !rq_tail[i]);

    // RD only for a queued read whose predecessor has gone
    assert property (@(posedge clk) !rst_n || !rq_issue[i] || rq_valid[i] && !rq_pred_valid[i]);
  end

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq
    logic pred_live;

    assign pred_live = wq_pred_wq[i] ? wq_pending[WQ_W'(wq_pred_idx[i])]
        && WQ_W'(wq_pred_idx[i]) != WQ_W'(i) : rq_valid[RQ_W'(wq_pred_idx[i])];

    assert property (@(posedge clk) !rst_n || !(wq_pending[i] && wq_pred_valid[i]) || pred_live);
    assert property (@(posedge clk) !rst_n || wq_pending[i] || !wq_tail[i]);

    // RMW read, WR, merge and read-out each in the state that expects it
    assert property (@(posedge clk) !rst_n || !wq_rmw_issue[i]
        || wq_state[i] == WQ_FIRST && !wq_pred_valid[i] && (wq_partial[i] || wq_scrub[i]));
    assert property (@(posedge clk) !rst_n || !wq_wr_issue[i] || wq_state[i] == WQ_MERGED
        || wq_state[i] == WQ_FIRST && !wq_pred_valid[i] && !wq_partial[i] && !wq_scrub[i]);
    assert property (@(posedge clk) !rst_n || !merge_hit[i] || wq_state[i] == WQ_RMW);
    assert property (@(posedge clk) !rst_n || !wq_readout[i] || wq_state[i] == WQ_WR_SENT);
  end

  // One chain tail per line, so the CAM finds at most one
  assert property (@(posedge clk) !rst_n || $onehot0({rq_match, wq_match}));

  // No insert into a full queue
  assert property (@(posedge clk) !rst_n || !ins_rq || !(&rq_valid));
  assert property (@(posedge clk) !rst_n || !ins_wq || |wq_state_is_free());

  // The free counts match the entries once the release being reported is added
  assert property (@(posedge clk) !rst_n || rq_free_count + (RQ_IDX_W + 1)'(rq_release_report)
      == (RQ_IDX_W + 1)'($countones(~rq_valid)));
  assert property (@(posedge clk) !rst_n || wq_free_count + (WQ_IDX_W + 1)'(wq_release_report)
      == (WQ_IDX_W + 1)'($countones(wq_state_is_free())));

  // A release is reported in the cycle after its entry left
  assert property (@(posedge clk) disable iff (!rst_n) |rq_issue |=> rq_release_report);
  assert property (@(posedge clk) disable iff (!rst_n) |wq_release |=> wq_release_report);
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_release_report |-> $past(|rq_issue));
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_release_report |-> $past(|wq_release));

  // One column command, one release per queue
  assert property (@(posedge clk) !rst_n || $onehot0({rq_issue, wq_rmw_issue, wq_wr_issue}));
  assert property (@(posedge clk) !rst_n || !col_valid || $onehot0({col_rd, col_rmw_rd, col_wr}));
  assert property (@(posedge clk) !rst_n || $onehot0(wq_release));
  assert property (@(posedge clk) !rst_n || $onehot0(merge_hit));

  function automatic logic [WQ_DEPTH-1:0] wq_state_is_free();
    logic [WQ_DEPTH-1:0] free;
    for (int unsigned i = 0; i < WQ_DEPTH; i++) free[i] = wq_state[i] == WQ_FREE;
    return free;
  endfunction

endmodule

bind vt_txq vt_txq_chk #(
    .RQ_DEPTH(RQ_DEPTH),
    .WQ_DEPTH(WQ_DEPTH)
) u_vt_txq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rq_valid     (rq_valid_q),
    .rq_pred_valid(rq_pred_valid_q),
    .rq_pred_wq   (rq_pred_wq_q),
    .rq_pred_idx  (rq_pred_idx_q),
    .rq_tail      (rq_tail_q),
    .wq_state     (wq_state_q),
    .wq_pending   (wq_pending),
    .wq_pred_valid(wq_pred_valid_q),
    .wq_pred_wq   (wq_pred_wq_q),
    .wq_pred_idx  (wq_pred_idx_q),
    .wq_tail      (wq_tail_q),
    .wq_partial   (wq_partial_q),
    .wq_scrub     (wq_scrub_q),
    .ins_rq       (ins_rq),
    .ins_wq       (ins_wq),
    .rq_match     (rq_match),
    .wq_match     (wq_match),
    .rq_free_count(rq_free_q),
    .wq_free_count(wq_free_q),
    .rq_release_report(rq_release_q),
    .wq_release_report(wq_release_q),
    .rq_issue     (rq_issue),
    .wq_rmw_issue (wq_rmw_issue),
    .wq_wr_issue  (wq_wr_issue),
    .merge_hit    (merge_hit),
    .wq_readout   (wq_readout),
    .wq_release   (wq_release),
    .col_valid    (sched.col_issued.valid),
    .col_rd       (col_rd),
    .col_rmw_rd   (col_rmw_rd),
    .col_wr       (col_wr)
);
