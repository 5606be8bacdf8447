// Chain, occupancy and handshake checks on vt_txq
module vt_txq_chk
  import vt_pkg::*;
#(
    parameter  int unsigned RQ_DEPTH = 64,
    parameter  int unsigned WQ_DEPTH = 32,
    localparam int unsigned RQ_W     = $clog2(RQ_DEPTH),
    localparam int unsigned WQ_W     = $clog2(WQ_DEPTH),
    localparam int unsigned PTR_W    = RQ_W > WQ_W ? RQ_W : WQ_W,
    localparam int unsigned STATE_W  = 3,
    localparam int unsigned ENTRIES  = RQ_DEPTH + WQ_DEPTH,
    localparam int unsigned ENTRY_W  = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // entries
    input logic          [RQ_DEPTH-1:0]              rq_valid,
    input logic          [RQ_DEPTH-1:0]              rq_pred_valid,
    input logic          [RQ_DEPTH-1:0]              rq_pred_wq,
    input logic          [RQ_DEPTH-1:0][  PTR_W-1:0] rq_pred_idx,
    input logic          [RQ_DEPTH-1:0]              rq_tail,
    input logic          [WQ_DEPTH-1:0][STATE_W-1:0] wq_state,
    input logic          [WQ_DEPTH-1:0]              wq_pending,
    input logic          [WQ_DEPTH-1:0]              wq_pred_valid,
    input logic          [WQ_DEPTH-1:0]              wq_pred_wq,
    input logic          [WQ_DEPTH-1:0][  PTR_W-1:0] wq_pred_idx,
    input logic          [WQ_DEPTH-1:0]              wq_tail,
    input logic          [WQ_DEPTH-1:0]              wq_partial,
    input logic          [WQ_DEPTH-1:0]              wq_scrub,
    input vt_line_addr_t [RQ_DEPTH-1:0]              rq_addr,
    input vt_line_addr_t [WQ_DEPTH-1:0]              wq_addr,

    // insert
    input logic                         ins_rq,
    input logic                         ins_wq,
    input logic          [RQ_DEPTH-1:0] rq_match,
    input logic          [WQ_DEPTH-1:0] wq_match,
    input logic          [  RQ_IDX_W:0] rq_free_count,
    input logic          [  WQ_IDX_W:0] wq_free_count,
    input logic                         rq_release_report,
    input logic                         wq_release_report,
    input logic          [    RQ_W-1:0] rq_alloc,
    input logic          [    WQ_W-1:0] wq_alloc,
    input vt_line_addr_t                ins_addr,
    input logic                         ins_pred_valid,
    input logic                         ins_pred_wq,
    input logic          [   PTR_W-1:0] ins_pred_idx,

    // events
    input logic [RQ_DEPTH-1:0] rq_issue,
    input logic [WQ_DEPTH-1:0] wq_rmw_issue,
    input logic [WQ_DEPTH-1:0] wq_wr_issue,
    input logic [WQ_DEPTH-1:0] wq_leave,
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

    pred_names_live :
    assert property (@(posedge clk) !rst_n || !(rq_valid[i] && rq_pred_valid[i]) || pred_live);
    assert property (@(posedge clk) !rst_n || rq_valid[i] || !rq_tail[i]);

    // RD only for a queued read whose predecessor has gone
    assert property (@(posedge clk) !rst_n || !rq_issue[i] || rq_valid[i] && !rq_pred_valid[i]);
  end

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq
    logic pred_live;

    assign pred_live = wq_pred_wq[i] ? wq_pending[WQ_W'(wq_pred_idx[i])]
        && WQ_W'(wq_pred_idx[i]) != WQ_W'(i) : rq_valid[RQ_W'(wq_pred_idx[i])];

    pred_names_live :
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

  // Yosys reads no $onehot0, so we clear the lowest set bit instead
  logic [ENTRIES-1:0] cam_match;
  logic [ENTRIES-1:0] col_issue;
  logic [2:0] col_kind;

  assign cam_match = {rq_match, wq_match};
  assign col_issue = {rq_issue, wq_rmw_issue | wq_wr_issue};
  assign col_kind  = {col_rd, col_rmw_rd, col_wr};

  // One chain tail per line, so the CAM finds at most one
  assert property (@(posedge clk) !rst_n || (cam_match & (cam_match - 1'b1)) == '0);

  // No insert into a full queue
  assert property (@(posedge clk) !rst_n || !ins_rq || !(&rq_valid));
  assert property (@(posedge clk) !rst_n || !ins_wq || |wq_state_is_free());

  // The free counts match the entries once the release being reported is added
  assert property (@(posedge clk) !rst_n || rq_free_count + (RQ_IDX_W + 1)'(rq_release_report)
      == (RQ_IDX_W + 1)'($countones(
      ~rq_valid
  )));
  assert property (@(posedge clk) !rst_n || wq_free_count + (WQ_IDX_W + 1)'(wq_release_report)
      == (WQ_IDX_W + 1)'($countones(
      wq_state_is_free()
  )));

`ifndef FORMAL
  // A release is reported in the cycle after its entry left
  assert property (@(posedge clk) disable iff (!rst_n) |rq_issue |=> rq_release_report);
  assert property (@(posedge clk) disable iff (!rst_n) |wq_release |=> wq_release_report);
  assert property (@(posedge clk) disable iff (!rst_n) rq_release_report |-> $past(|rq_issue));
  assert property (@(posedge clk) disable iff (!rst_n) wq_release_report |-> $past(|wq_release));
`endif

  // One column command, one release per queue
  assert property (@(posedge clk) !rst_n || (col_issue & (col_issue - 1'b1)) == '0
      && (wq_rmw_issue & wq_wr_issue) == '0);
  assert property (@(posedge clk) !rst_n || !col_valid || (col_kind & (col_kind - 1'b1)) == '0);
  assert property (@(posedge clk) !rst_n || (wq_release & (wq_release - 1'b1)) == '0);
  assert property (@(posedge clk) !rst_n || (merge_hit & (merge_hit - 1'b1)) == '0);

  // Same-line order over both queues. Entry e is read entry e below RQ_DEPTH
  // and write entry e - RQ_DEPTH above. We keep our own age matrix of both
  // queues, and registers of each entry's chain state one cycle back.
  logic          [ENTRIES-1:0]              in_chain;
  logic          [ENTRIES-1:0]              leave;
  logic          [ENTRIES-1:0]              pred_valid;
  logic          [ENTRIES-1:0][ENTRY_W-1:0] pred;
  vt_line_addr_t [ENTRIES-1:0]              addr;
  logic                                     ins;
  logic          [ENTRY_W-1:0]              ins_entry;
  logic          [ENTRY_W-1:0]              ins_pred;
  logic          [ENTRIES-1:0]              same_line;
  logic          [ENTRIES-1:0]              youngest;
  logic                                     alloc_free;
  logic                                     ins_pred_ok;

  function automatic logic [ENTRY_W-1:0] entry_of(logic from_wq, logic [PTR_W-1:0] idx);
    return from_wq ? ENTRY_W'(RQ_DEPTH) + ENTRY_W'(WQ_W'(idx)) : ENTRY_W'(RQ_W'(idx));
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < RQ_DEPTH; e++) begin
      in_chain[e]   = rq_valid[e];
      leave[e]      = rq_issue[e];
      pred_valid[e] = rq_pred_valid[e];
      pred[e]       = entry_of(rq_pred_wq[e], rq_pred_idx[e]);
      addr[e]       = rq_addr[e];
    end
    for (int unsigned e = 0; e < WQ_DEPTH; e++) begin
      in_chain[RQ_DEPTH+e]   = wq_pending[e];
      leave[RQ_DEPTH+e]      = wq_leave[e];
      pred_valid[RQ_DEPTH+e] = wq_pred_valid[e];
      pred[RQ_DEPTH+e]       = entry_of(wq_pred_wq[e], wq_pred_idx[e]);
      addr[RQ_DEPTH+e]       = wq_addr[e];
    end
  end

  assign ins = ins_rq || ins_wq;
  assign ins_entry = entry_of(ins_wq, PTR_W'(ins_wq ? PTR_W'(wq_alloc) : PTR_W'(rq_alloc)));
  assign ins_pred = entry_of(ins_pred_wq, ins_pred_idx);
  assign alloc_free = ins_wq ? wq_state[wq_alloc] == WQ_FREE : !rq_valid[rq_alloc];

  // older[a][b]: entry a was admitted before entry b
  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < ENTRIES; e++) older[e] <= '0;
    end else if (ins) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        older[e][ins_entry] <= ENTRY_W'(e) != ins_entry;
        older[ins_entry][e] <= 1'b0;
      end
    end
  end

  // The new entry's predecessor is the youngest entry of its line that stays
  // in its chain this cycle, and there is none only if no such entry exists.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      same_line[e] = in_chain[e] && !leave[e] && addr[e] == ins_addr;
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      youngest[e] = same_line[e] && !(|(same_line & older[e]));
    end
  end

  assign ins_pred_ok = ins_pred_valid == |same_line && (!ins_pred_valid || youngest[ins_pred]);

  // Chain state one cycle back
  logic [ENTRIES-1:0][ENTRY_W-1:0] pred_q;

  always_ff @(posedge clk) pred_q <= pred;

`ifdef FORMAL
  logic [ENTRIES-1:0] stays_q;
  logic [ENTRIES-1:0] stays_out_q;
  logic [ENTRIES-1:0] inserted_q;
  logic [ENTRIES-1:0] pred_kept_q;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      stays_q[e]     <= rst_n && in_chain[e] && !leave[e];
      inserted_q[e]  <= rst_n && ins && ins_entry == ENTRY_W'(e);
      stays_out_q[e] <= rst_n && (!in_chain[e] || leave[e]) && !(ins && ins_entry == ENTRY_W'(e));
      pred_kept_q[e] <= rst_n && in_chain[e] && !leave[e] && pred_valid[e] && !leave[pred[e]];
    end
  end
`endif

  for (genvar e = 0; e < ENTRIES; e++) begin : g_order
    logic pred_ok;

    // The predecessor is older and of the same line
    assign pred_ok = older[pred[e]][e] && addr[pred[e]] == addr[e];

`ifdef FORMAL
    f_pred_order :
    assert property (@(posedge clk) !rst_n || !(in_chain[e] && pred_valid[e]) || pred_ok);
    f_pred_kept :
    assert property (@(posedge clk) !rst_n || !pred_kept_q[e] || pred_valid[e] && pred[e] == pred_q[e]);
    f_entry_kept :
    assert property (@(posedge clk) !rst_n || !stays_q[e] || in_chain[e]);
    f_entry_added :
    assert property (@(posedge clk) !rst_n || !inserted_q[e] || in_chain[e]);
    f_entry_gone :
    assert property (@(posedge clk) !rst_n || !stays_out_q[e] || !in_chain[e]);
`else
    a_pred_order :
    assert property (@(posedge clk) disable iff (!rst_n) in_chain[e] && pred_valid[e] |-> pred_ok)
    else $error("predecessor of entry %0d is younger or of another line", e);
    a_pred_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_chain[e] && !leave[e] && pred_valid[e] && !leave[pred[e]] |=> pred_valid[e] && pred[e] == pred_q[e])
    else $error("entry %0d lost its predecessor before it left", e);
    a_entry_kept :
    assert property (@(posedge clk) disable iff (!rst_n) in_chain[e] && !leave[e] |=> in_chain[e])
    else $error("entry %0d left its chain without a command", e);
    a_entry_added :
    assert property (@(posedge clk) disable iff (!rst_n) ins && ins_entry == ENTRY_W'(e) |=> in_chain[e])
    else $error("entry %0d not taken at insert", e);
    a_entry_gone :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!in_chain[e] || leave[e]) && !(ins && ins_entry == ENTRY_W'(e)) |=> !in_chain[e])
    else $error("entry %0d in its chain without an insert", e);
`endif
  end

`ifdef FORMAL
  f_alloc_free :
  assert property (@(posedge clk) !rst_n || !ins || alloc_free);
  f_ins_pred :
  assert property (@(posedge clk) !rst_n || !ins || ins_pred_ok);
`else
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) ins |-> alloc_free)
  else $error("insert into a live entry");
  a_ins_pred :
  assert property (@(posedge clk) disable iff (!rst_n) ins |-> ins_pred_ok)
  else $error("new entry's predecessor is not the youngest entry of its line");
`endif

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
    .clk              (clk),
    .rst_n            (rst_n),
    .rq_valid         (rq_valid_q),
    .rq_pred_valid    (rq_pred_valid_q),
    .rq_pred_wq       (rq_pred_wq_q),
    .rq_pred_idx      (rq_pred_idx_q),
    .rq_tail          (rq_tail_q),
    .wq_state         (wq_state_q),
    .wq_pending       (wq_pending),
    .wq_pred_valid    (wq_pred_valid_q),
    .wq_pred_wq       (wq_pred_wq_q),
    .wq_pred_idx      (wq_pred_idx_q),
    .wq_tail          (wq_tail_q),
    .wq_partial       (wq_partial_q),
    .wq_scrub         (wq_scrub_q),
    .rq_addr          (rq_addr_q),
    .wq_addr          (wq_addr_q),
    .ins_rq           (ins_rq),
    .ins_wq           (ins_wq),
    .rq_match         (rq_match),
    .wq_match         (wq_match),
    .rq_free_count    (rq_free_q),
    .wq_free_count    (wq_free_q),
    .rq_release_report(rq_release_q),
    .wq_release_report(wq_release_q),
    .rq_alloc         (rq_alloc),
    .wq_alloc         (wq_alloc),
    .ins_addr         (ins_addr),
    .ins_pred_valid   (ins_pred_valid),
    .ins_pred_wq      (ins_pred_wq),
    .ins_pred_idx     (ins_pred_idx),
    .rq_issue         (rq_issue),
    .wq_rmw_issue     (wq_rmw_issue),
    .wq_wr_issue      (wq_wr_issue),
    .wq_leave         (wq_leave),
    .merge_hit        (merge_hit),
    .wq_readout       (wq_readout),
    .wq_release       (wq_release),
    .col_valid        (sched.col_issued.valid),
    .col_rd           (col_rd),
    .col_rmw_rd       (col_rmw_rd),
    .col_wr           (col_wr)
);
