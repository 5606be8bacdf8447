// Read and write queues of one subchannel, with the write data buffer.
// Every admitted line looks up the tail of its line's chain in a CAM over both
// queues and keeps it as its single predecessor, and it stays blocked until
// that entry has issued its last column command or retired, so accesses to
// one line issue in admission order. The insert sees every issue, retirement,
// drop and row command of its own cycle. Partial writes and scrubs run their
// read-modify-write here, and per-entry flags tell the scheduler which writes
// wait on a read so that a write drain cannot hang on one.
module vt_txq
  import vt_pkg::*;
#(
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32,
    parameter int unsigned NUM_RANKS = 2
) (
    input logic    clk,
    input logic    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the age caps and the write latency are read here.
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    vt_admit_if.txq   admit,
    vt_sched_if.txq   sched,
    vt_merge_if.txq   merge,
    vt_wcommit_if.txq wcommit,

    // WR line to the encoder, cycle c + WRLAT - 1 for a WR in cycle c
    output logic              wdb_valid,
    output logic [LINE_W-1:0] wdb_data
);

  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);
  localparam int unsigned PTR_W = RQ_W > WQ_W ? RQ_W : WQ_W;
  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);

  typedef enum logic [2:0] {
    WQ_FREE,
    WQ_FIRST,
    WQ_RMW,
    WQ_MERGED,
    WQ_WR_SENT,
    WQ_RETIRED
  } wq_state_e;

  // One-hot to index
  function automatic logic [PTR_W-1:0] encode_rq(logic [RQ_DEPTH-1:0] onehot);
    logic [PTR_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      if (onehot[i]) idx |= PTR_W'(i);
    end
    return idx;
  endfunction

  function automatic logic [PTR_W-1:0] encode_wq(logic [WQ_DEPTH-1:0] onehot);
    logic [PTR_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < WQ_DEPTH; i++) begin
      if (onehot[i]) idx |= PTR_W'(i);
    end
    return idx;
  endfunction

  function automatic logic [BANK_IDX_W-1:0] bank_index(logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                                       logic [BA_W-1:0] bank);
    return BANK_IDX_W'({rank, bg, bank});
  endfunction

  // Entry state
  logic          [RQ_DEPTH-1:0]                 rq_valid_q;
  vt_line_addr_t [RQ_DEPTH-1:0]                 rq_addr_q;
  logic          [RQ_DEPTH-1:0][    PORT_W-1:0] rq_port_q;
  logic          [RQ_DEPTH-1:0]                 rq_lat_q;
  logic          [RQ_DEPTH-1:0][     TAG_W-1:0] rq_tag_q;
  logic          [RQ_DEPTH-1:0]                 rq_pred_valid_q;
  logic          [RQ_DEPTH-1:0]                 rq_pred_wq_q;
  logic          [RQ_DEPTH-1:0][     PTR_W-1:0] rq_pred_idx_q;
  logic          [RQ_DEPTH-1:0]                 rq_tail_q;
  logic          [RQ_DEPTH-1:0]                 rq_hit_q;
  logic          [RQ_DEPTH-1:0][     CYC_W-1:0] rq_age_q;
  logic          [RQ_DEPTH-1:0]                 rq_aged_q;
  logic          [RQ_DEPTH-1:0]                 rq_promote_q;

  wq_state_e     [WQ_DEPTH-1:0]                 wq_state_q;
  vt_line_addr_t [WQ_DEPTH-1:0]                 wq_addr_q;
  logic          [WQ_DEPTH-1:0][    PORT_W-1:0] wq_port_q;
  logic          [WQ_DEPTH-1:0][     TAG_W-1:0] wq_tag_q;
  logic          [WQ_DEPTH-1:0]                 wq_partial_q;
  logic          [WQ_DEPTH-1:0]                 wq_scrub_q;
  logic          [WQ_DEPTH-1:0]                 wq_pred_valid_q;
  logic          [WQ_DEPTH-1:0]                 wq_pred_wq_q;
  logic          [WQ_DEPTH-1:0][     PTR_W-1:0] wq_pred_idx_q;
  logic          [WQ_DEPTH-1:0]                 wq_tail_q;
  logic          [WQ_DEPTH-1:0]                 wq_hit_q;
  logic          [WQ_DEPTH-1:0][     CYC_W-1:0] wq_age_q;
  logic          [WQ_DEPTH-1:0]                 wq_aged_q;
  logic          [WQ_DEPTH-1:0]                 wq_waits_read_q;
  logic          [WQ_DEPTH-1:0]                 wq_promote_q;

  logic          [WQ_DEPTH-1:0]                 wq_pending;
  logic          [WQ_DEPTH-1:0]                 wq_free;
  logic          [WQ_DEPTH-1:0]                 wq_retired;

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq_class
    assign wq_pending[i] = wq_state_q[i] == WQ_FIRST || wq_state_q[i] == WQ_RMW
        || wq_state_q[i] == WQ_MERGED;
    assign wq_free[i] = wq_state_q[i] == WQ_FREE;
    assign wq_retired[i] = wq_state_q[i] == WQ_RETIRED;
  end

  // Column command of this cycle
  logic col_rd;
  logic col_rmw_rd;
  logic col_wr;

  assign col_rd = sched.col_issued.valid && sched.col_issued.cmd == COL_RD && !sched.col_from_wq;
  assign col_rmw_rd = sched.col_issued.valid && sched.col_issued.cmd == COL_RD
      && sched.col_from_wq && sched.col_rmw_rd;
  assign col_wr = sched.col_issued.valid && sched.col_issued.cmd == COL_WR && sched.col_from_wq;

  logic [RQ_DEPTH-1:0] rq_issue;
  logic [WQ_DEPTH-1:0] wq_rmw_issue;
  logic [WQ_DEPTH-1:0] wq_wr_issue;

  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq_issue
    assign rq_issue[i] = col_rd && sched.col_rq_idx == RQ_IDX_W'(i);
  end

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq_issue
    assign wq_rmw_issue[i] = col_rmw_rd && sched.col_wq_idx == WQ_IDX_W'(i);
    assign wq_wr_issue[i]  = col_wr && sched.col_wq_idx == WQ_IDX_W'(i);
  end

  // Merge of an RMW read, or retirement without a WR
  logic [WQ_DEPTH-1:0] merge_hit;
  logic                merge_partial;
  logic                merge_scrub;
  logic                merge_keep;
  logic [WQ_DEPTH-1:0] merge_write;
  logic [WQ_DEPTH-1:0] merge_retire;

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_merge_hit
    assign merge_hit[i] = merge.valid && merge.wq_idx == WQ_IDX_W'(i);
  end

  assign merge_partial = |(merge_hit & wq_partial_q);
  assign merge_scrub   = |(merge_hit & wq_scrub_q);

  // A partial write merges unless its read was uncorrectable; a scrub writes back only corrected data
  assign merge_keep = (merge_partial && merge.status != ECC_UNCORR)
      || (merge_scrub && merge.status == ECC_CORRECTED);
  assign merge_write = merge_keep ? merge_hit : '0;
  assign merge_retire = merge_keep ? '0 : merge_hit;

  // Entries leaving their chain this cycle
  logic [RQ_DEPTH-1:0] rq_leave;
  logic [WQ_DEPTH-1:0] wq_leave;

  assign rq_leave = rq_issue;
  assign wq_leave = wq_wr_issue | merge_retire;

  // WDB
  logic            readout_valid;
  logic [WQ_W-1:0] readout_idx;
  logic [WQ_W-1:0] wq_alloc;
  logic [WQ_W-1:0] merge_idx;
  logic [WQ_W-1:0] wr_idx;

  assign merge_idx = WQ_W'(merge.wq_idx);
  assign wr_idx = WQ_W'(sched.col_wq_idx);

  // Releases: read-out first, a retired entry when the port is free
  logic [WQ_DEPTH-1:0] wq_readout;
  logic [WQ_DEPTH-1:0] retire_release;
  logic [WQ_DEPTH-1:0] wq_release;

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_readout
    assign wq_readout[i] = readout_valid && readout_idx == WQ_W'(i);
  end

  always_comb begin
    retire_release = '0;
    if (!readout_valid) begin
      for (int i = WQ_DEPTH - 1; i >= 0; i--) begin
        if (wq_retired[i]) retire_release = WQ_DEPTH'(1) << i;
      end
    end
  end

  assign wq_release = wq_readout | retire_release;

  // Insert
  logic                     ins_rq;
  logic                     ins_wq;
  logic                     ins_full_write;
  vt_line_addr_t            ins_addr;
  logic          [RQ_W-1:0] rq_alloc;

  assign ins_wq = admit.valid && (admit.req.write || admit.req.scrub);
  assign ins_rq = admit.valid && !(admit.req.write || admit.req.scrub);
  assign ins_full_write = ins_wq && !admit.req.partial && !admit.req.scrub;
  assign ins_addr = admit.req.addr;

  // Only entries free at the start of the cycle are allocated
  always_comb begin
    rq_alloc = '0;
    for (int i = RQ_DEPTH - 1; i >= 0; i--) begin
      if (!rq_valid_q[i]) rq_alloc = RQ_W'(i);
    end
    wq_alloc = '0;
    for (int i = WQ_DEPTH - 1; i >= 0; i--) begin
      if (wq_free[i]) wq_alloc = WQ_W'(i);
    end
  end

  // Line CAM: only a chain tail that stays in its chain this cycle matches
  logic [RQ_DEPTH-1:0] rq_match;
  logic [WQ_DEPTH-1:0] wq_match;
  logic                ins_pred_valid;
  logic                ins_pred_wq;
  logic [   PTR_W-1:0] ins_pred_idx;
  logic                ins_waits_read;

  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq_cam
    assign rq_match[i] = admit.valid && rq_valid_q[i] && rq_tail_q[i] && !rq_leave[i]
        && rq_addr_q[i] == ins_addr;
  end

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq_cam
    assign wq_match[i] = admit.valid && wq_pending[i] && wq_tail_q[i] && !wq_leave[i]
        && wq_addr_q[i] == ins_addr;
  end

  assign ins_pred_valid = |rq_match || |wq_match;
  assign ins_pred_wq = |wq_match;
  assign ins_pred_idx = encode_rq(rq_match) | encode_wq(wq_match);
  assign ins_waits_read = |rq_match || |(wq_match & wq_waits_read_q);

  // Row hit against the bank's state after this cycle's row command
  logic                  row_act;
  logic                  row_pre;
  logic                  row_preab;
  logic [BANK_IDX_W-1:0] row_bank;
  logic [BANK_IDX_W-1:0] ins_bank;
  logic                  ins_bank_open;
  logic [     ROW_W-1:0] ins_bank_row;
  logic                  ins_hit;

  assign row_act   = sched.row_issued.valid && sched.row_issued.cmd == ROW_ACT;
  assign row_pre   = sched.row_issued.valid && sched.row_issued.cmd == ROW_PRE;
  assign row_preab = sched.row_issued.valid && sched.row_issued.cmd == ROW_PREAB;
  assign row_bank  = bank_index(sched.row_issued.rank, sched.row_issued.bg, sched.row_issued.bank);

  // verilator lint_off UNUSEDSIGNAL
  // Phases and the column address belong to the PHY side; the queue only needs the kind and target.
  logic slot_fields_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign slot_fields_unused = ^{sched.row_issued.phase, sched.col_issued.rank, sched.col_issued.bg,
                                sched.col_issued.bank, sched.col_issued.addr, sched.col_issued.phase};
  assign ins_bank = bank_index(ins_addr.rank, ins_addr.bg, ins_addr.bank);

  always_comb begin
    ins_bank_open = sched.bank_open[ins_bank];
    ins_bank_row  = sched.bank_row[ins_bank];
    if (row_act && row_bank == ins_bank) begin
      ins_bank_open = 1'b1;
      ins_bank_row  = sched.row_issued.addr;
    end else if ((row_pre && row_bank == ins_bank)
        || (row_preab && sched.row_issued.rank == ins_addr.rank)) begin
      ins_bank_open = 1'b0;
    end
  end

  assign ins_hit = ins_bank_open && ins_bank_row == ins_addr.row;

  // Row-hit broadcast to queued entries
  function automatic logic next_hit(logic hit, logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                    logic [BA_W-1:0] bank, logic [ROW_W-1:0] row);
    logic same_bank;
    logic hit_after;
    same_bank = bank_index(rank, bg, bank) == row_bank;
    if (row_act && same_bank) begin
      hit_after = row == sched.row_issued.addr;
    end else if (row_pre && same_bank) begin
      hit_after = 1'b0;
    end else if (row_preab && rank == sched.row_issued.rank) begin
      hit_after = 1'b0;
    end else begin
      hit_after = hit;
    end
    return hit_after;
  endfunction

  // Priority inheritance along a line's chain: the predecessor of a
  // latency-class read or of a promoted entry is promoted too, one link per
  // cycle, so a latency-class read never waits behind an ordinary entry.
  logic [RQ_DEPTH-1:0] rq_inherit;
  logic [WQ_DEPTH-1:0] wq_inherit;

  always_comb begin
    rq_inherit = '0;
    wq_inherit = '0;
    for (int unsigned j = 0; j < RQ_DEPTH; j++) begin
      if (rq_valid_q[j] && rq_pred_valid_q[j] && (rq_lat_q[j] || rq_promote_q[j])) begin
        if (rq_pred_wq_q[j]) wq_inherit[WQ_W'(rq_pred_idx_q[j])] = 1'b1;
        else rq_inherit[RQ_W'(rq_pred_idx_q[j])] = 1'b1;
      end
    end
    for (int unsigned j = 0; j < WQ_DEPTH; j++) begin
      if (wq_pending[j] && wq_pred_valid_q[j] && wq_promote_q[j]) begin
        if (wq_pred_wq_q[j]) wq_inherit[WQ_W'(wq_pred_idx_q[j])] = 1'b1;
        else rq_inherit[RQ_W'(wq_pred_idx_q[j])] = 1'b1;
      end
    end
  end

  // Ports waiting on each entry, gathered back along the chain one link per
  // cycle. The scheduler lets a miss take its ACT on the token of any of
  // these ports, so an entry never waits for another port's token. A scrub
  // adds no port.
  logic [RQ_DEPTH-1:0][MAX_PORTS-1:0] rq_waiters_q;
  logic [WQ_DEPTH-1:0][MAX_PORTS-1:0] wq_waiters_q;
  logic [RQ_DEPTH-1:0][MAX_PORTS-1:0] rq_waiters_d;
  logic [WQ_DEPTH-1:0][MAX_PORTS-1:0] wq_waiters_d;

  // Successor fields, read successors first. The arrays are unpacked so that
  // the simulator indexes them directly in the loop below, where a packed
  // array costs a shift and a mask per access.
  localparam int unsigned SUCCESSORS = RQ_DEPTH + WQ_DEPTH;

  logic                 succ_linked  [SUCCESSORS];
  logic                 succ_pred_wq [SUCCESSORS];
  logic [    PTR_W-1:0] succ_pred_idx[SUCCESSORS];
  logic [MAX_PORTS-1:0] succ_ports   [SUCCESSORS];

  for (genvar j = 0; j < RQ_DEPTH; j++) begin : g_rq_succ
    assign succ_linked[j]   = rq_valid_q[j] && rq_pred_valid_q[j];
    assign succ_pred_wq[j]  = rq_pred_wq_q[j];
    assign succ_pred_idx[j] = rq_pred_idx_q[j];
    assign succ_ports[j]    = rq_waiters_q[j] | MAX_PORTS'(1) << rq_port_q[j];
  end

  for (genvar j = 0; j < WQ_DEPTH; j++) begin : g_wq_succ
    assign succ_linked[RQ_DEPTH+j]   = wq_pending[j] && wq_pred_valid_q[j];
    assign succ_pred_wq[RQ_DEPTH+j]  = wq_pred_wq_q[j];
    assign succ_pred_idx[RQ_DEPTH+j] = wq_pred_idx_q[j];
    assign succ_ports[RQ_DEPTH+j]    = wq_waiters_q[j]
        | (wq_scrub_q[j] ? '0 : MAX_PORTS'(1) << wq_port_q[j]);
  end

  // Every entry has at most one successor. A successor ORs its ports in at
  // the one-hot position of its predecessor, one row per port, and each bit
  // is a wide AND-OR over the successors. We decode rather than index
  // because synthesis builds an indexed accumulate as a chain through every
  // entry.
  logic [RQ_DEPTH-1:0] rq_waiters_by_port[MAX_PORTS];
  logic [WQ_DEPTH-1:0] wq_waiters_by_port[MAX_PORTS];

  always_comb begin
    for (int unsigned p = 0; p < MAX_PORTS; p++) begin
      rq_waiters_by_port[p] = '0;
      wq_waiters_by_port[p] = '0;
    end
    for (int unsigned s = 0; s < SUCCESSORS; s++) begin
      automatic logic [RQ_DEPTH-1:0] to_rq = succ_linked[s] && !succ_pred_wq[s]
          ? RQ_DEPTH'(1) << RQ_W'(succ_pred_idx[s]) : '0;
      automatic logic [WQ_DEPTH-1:0] to_wq = succ_linked[s] && succ_pred_wq[s]
          ? WQ_DEPTH'(1) << WQ_W'(succ_pred_idx[s]) : '0;
      for (int unsigned p = 0; p < MAX_PORTS; p++) begin
        rq_waiters_by_port[p] |= succ_ports[s][p] ? to_rq : '0;
        wq_waiters_by_port[p] |= succ_ports[s][p] ? to_wq : '0;
      end
    end
  end

  for (genvar k = 0; k < RQ_DEPTH; k++) begin : g_rq_waiters
    for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
      assign rq_waiters_d[k][p] = rq_waiters_by_port[p][k];
    end
  end

  for (genvar k = 0; k < WQ_DEPTH; k++) begin : g_wq_waiters
    for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
      assign wq_waiters_d[k][p] = wq_waiters_by_port[p][k];
    end
  end

  // A freed entry keeps its bits for one cycle, until its successors have
  // dropped their pointers, which is before it can be allocated again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_waiters_q <= '0;
      wq_waiters_q <= '0;
    end else begin
      rq_waiters_q <= rq_waiters_d;
      wq_waiters_q <= wq_waiters_d;
    end
  end

  // Read queue entries
  logic [RQ_DEPTH-1:0] rq_pred_leaves;

  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq
    logic insert_here;

    assign insert_here = ins_rq && rq_alloc == RQ_W'(i);
    assign rq_pred_leaves[i] = rq_pred_wq_q[i] ? wq_leave[WQ_W'(rq_pred_idx_q[i])]
        : rq_leave[RQ_W'(rq_pred_idx_q[i])];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rq_valid_q[i]      <= 1'b0;
        rq_pred_valid_q[i] <= 1'b0;
        rq_tail_q[i]       <= 1'b0;
        rq_hit_q[i]        <= 1'b0;
        rq_age_q[i]        <= '0;
        rq_aged_q[i]       <= 1'b0;
        rq_promote_q[i]    <= 1'b0;
      end else if (insert_here) begin
        rq_valid_q[i]      <= 1'b1;
        rq_pred_valid_q[i] <= ins_pred_valid;
        rq_tail_q[i]       <= 1'b1;
        rq_hit_q[i]        <= ins_hit;
        rq_age_q[i]        <= '0;
        rq_aged_q[i]       <= 1'b0;
        rq_promote_q[i]    <= 1'b0;
      end else if (rq_issue[i]) begin
        rq_valid_q[i]      <= 1'b0;
        rq_pred_valid_q[i] <= 1'b0;
        rq_tail_q[i]       <= 1'b0;
        rq_promote_q[i]    <= 1'b0;
      end else if (rq_valid_q[i]) begin
        if (rq_pred_leaves[i]) rq_pred_valid_q[i] <= 1'b0;
        if (rq_match[i]) rq_tail_q[i] <= 1'b0;
        if ((ins_wq || (ins_rq && admit.req.lat_class)) && rq_match[i]) rq_promote_q[i] <= 1'b1;
        if (rq_inherit[i]) rq_promote_q[i] <= 1'b1;
        rq_hit_q[i] <= next_hit(
            rq_hit_q[i], rq_addr_q[i].rank, rq_addr_q[i].bg, rq_addr_q[i].bank, rq_addr_q[i].row
        );
        if (!rq_aged_q[i]) rq_age_q[i] <= rq_age_q[i] + 1'b1;
        rq_aged_q[i] <= rq_age_q[i] >= cfg.age_cap_cyc;
      end
    end

    always_ff @(posedge clk) begin
      if (insert_here) begin
        rq_addr_q[i]     <= ins_addr;
        rq_port_q[i]     <= admit.req.port;
        rq_lat_q[i]      <= admit.req.lat_class;
        rq_tag_q[i]      <= admit.req.tag;
        rq_pred_wq_q[i]  <= ins_pred_wq;
        rq_pred_idx_q[i] <= ins_pred_idx;
      end
    end
  end

  // Write queue entries
  logic [WQ_DEPTH-1:0] wq_pred_leaves;
  logic [WQ_DEPTH-1:0] wq_pred_waits_read;

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq
    logic insert_here;
    logic pred_valid_next;

    assign insert_here = ins_wq && wq_alloc == WQ_W'(i);
    assign wq_pred_leaves[i] = wq_pred_wq_q[i] ? wq_leave[WQ_W'(wq_pred_idx_q[i])]
        : rq_leave[RQ_W'(wq_pred_idx_q[i])];
    assign wq_pred_waits_read[i] = !wq_pred_wq_q[i] || wq_waits_read_q[WQ_W'(wq_pred_idx_q[i])];
    assign pred_valid_next = wq_pred_valid_q[i] && !wq_pred_leaves[i];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wq_state_q[i]      <= WQ_FREE;
        wq_pred_valid_q[i] <= 1'b0;
        wq_tail_q[i]       <= 1'b0;
        wq_hit_q[i]        <= 1'b0;
        wq_age_q[i]        <= '0;
        wq_aged_q[i]       <= 1'b0;
        wq_waits_read_q[i] <= 1'b0;
        wq_promote_q[i]    <= 1'b0;
      end else if (insert_here) begin
        wq_state_q[i]      <= WQ_FIRST;
        wq_pred_valid_q[i] <= ins_pred_valid;
        wq_tail_q[i]       <= 1'b1;
        wq_hit_q[i]        <= ins_hit;
        wq_age_q[i]        <= '0;
        wq_aged_q[i]       <= 1'b0;
        wq_waits_read_q[i] <= ins_waits_read;
        wq_promote_q[i]    <= 1'b0;
      end else begin
        // state
        unique case (wq_state_q[i])
          WQ_FIRST: begin
            if (wq_wr_issue[i]) wq_state_q[i] <= WQ_WR_SENT;
            else if (wq_rmw_issue[i]) wq_state_q[i] <= WQ_RMW;
          end
          WQ_RMW: begin
            if (merge_write[i]) wq_state_q[i] <= WQ_MERGED;
            else if (merge_retire[i]) wq_state_q[i] <= WQ_RETIRED;
          end
          WQ_MERGED: begin
            if (wq_wr_issue[i]) wq_state_q[i] <= WQ_WR_SENT;
          end
          WQ_WR_SENT: begin
            if (wq_readout[i]) wq_state_q[i] <= WQ_FREE;
          end
          WQ_RETIRED: begin
            if (retire_release[i]) wq_state_q[i] <= WQ_FREE;
          end
          default: begin
          end
        endcase

        // chain
        if (wq_pending[i]) begin
          if (wq_pred_leaves[i]) wq_pred_valid_q[i] <= 1'b0;
          if (wq_match[i] || wq_leave[i]) wq_tail_q[i] <= 1'b0;
          if (ins_rq && wq_match[i]) wq_promote_q[i] <= 1'b1;
          if (wq_inherit[i]) wq_promote_q[i] <= 1'b1;
          wq_waits_read_q[i] <= pred_valid_next && wq_pred_waits_read[i];
          wq_hit_q[i] <= next_hit(
              wq_hit_q[i], wq_addr_q[i].rank, wq_addr_q[i].bg, wq_addr_q[i].bank, wq_addr_q[i].row
          );
          if (!wq_aged_q[i]) wq_age_q[i] <= wq_age_q[i] + 1'b1;
          wq_aged_q[i] <= wq_age_q[i] >= cfg.wr_age_cap_cyc;
        end

        if (wq_leave[i]) begin
          wq_promote_q[i]    <= 1'b0;
          wq_waits_read_q[i] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (insert_here) begin
        wq_addr_q[i]     <= ins_addr;
        wq_port_q[i]     <= admit.req.port;
        wq_tag_q[i]      <= admit.req.tag;
        wq_partial_q[i]  <= admit.req.partial && !admit.req.scrub;
        wq_scrub_q[i]    <= admit.req.scrub;
        wq_pred_wq_q[i]  <= ins_pred_wq;
        wq_pred_idx_q[i] <= ins_pred_idx;
      end
    end
  end

  // Write data buffer. A scrub takes every byte from its merge, a full write none.
  logic [LINE_BYTES-1:0] ins_select;

  always_comb begin
    ins_select = admit.strb;
    if (admit.req.scrub) ins_select = '0;
    else if (ins_full_write) ins_select = '1;
  end

  vt_txq_wdb #(
      .WQ_DEPTH(WQ_DEPTH)
  ) u_wdb (
      .clk       (clk),
      .rst_n     (rst_n),
      .wrlat     (cfg.phy_wrlat),
      .adm_valid (ins_wq),
      .adm_idx   (wq_alloc),
      .adm_data  (admit.data),
      .adm_select(ins_select),
      .mrg_valid (merge.valid && merge_keep),
      .mrg_idx   (merge_idx),
      .mrg_data  (merge.data),
      .wr_issue  (col_wr),
      .wr_idx    (wr_idx),
      .ro_valid  (readout_valid),
      .ro_idx    (readout_idx),
      .wdb_valid (wdb_valid),
      .wdb_data  (wdb_data)
  );

  // Age matrices
  vt_txq_age #(
      .DEPTH(RQ_DEPTH)
  ) u_rq_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .insert    (ins_rq),
      .insert_idx(rq_alloc),
      .older     (sched.rq_older)
  );

  vt_txq_age #(
      .DEPTH(WQ_DEPTH)
  ) u_wq_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .insert    (ins_wq),
      .insert_idx(wq_alloc),
      .older     (sched.wq_older)
  );

  // Releases reach admission from registers, one cycle after the entry is
  // free, and the free counts follow these reports. The queue then looks one
  // entry fuller for a cycle, which only holds admission back.
  logic              rq_release_q;
  logic [PORT_W-1:0] rq_release_port_q;
  logic              wq_release_q;
  logic [PORT_W-1:0] wq_release_port_q;
  logic              wq_release_scrub_q;
  logic [PORT_W-1:0] wq_release_port;
  logic              wq_release_scrub;

  always_comb begin
    wq_release_port  = '0;
    wq_release_scrub = 1'b0;
    for (int unsigned i = 0; i < WQ_DEPTH; i++) begin
      if (wq_release[i]) begin
        wq_release_port  = wq_port_q[i];
        wq_release_scrub = wq_scrub_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_release_q <= 1'b0;
      wq_release_q <= 1'b0;
    end else begin
      rq_release_q <= col_rd;
      wq_release_q <= |wq_release;
    end
  end

  always_ff @(posedge clk) begin
    rq_release_port_q  <= rq_port_q[RQ_W'(sched.col_rq_idx)];
    wq_release_port_q  <= wq_release_port;
    wq_release_scrub_q <= wq_release_scrub;
  end

  assign admit.rq_release       = rq_release_q;
  assign admit.rq_release_port  = rq_release_port_q;
  assign admit.wq_release       = wq_release_q;
  assign admit.wq_release_port  = wq_release_port_q;
  assign admit.wq_release_scrub = wq_release_scrub_q;

  // Free counts
  logic [RQ_IDX_W:0] rq_free_q;
  logic [WQ_IDX_W:0] wq_free_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_free_q <= (RQ_IDX_W + 1)'(RQ_DEPTH);
      wq_free_q <= (WQ_IDX_W + 1)'(WQ_DEPTH);
    end else begin
      rq_free_q <= rq_free_q - (RQ_IDX_W + 1)'(ins_rq) + (RQ_IDX_W + 1)'(rq_release_q);
      wq_free_q <= wq_free_q - (WQ_IDX_W + 1)'(ins_wq) + (WQ_IDX_W + 1)'(wq_release_q);
    end
  end

  assign admit.rq_free = rq_free_q;
  assign admit.wq_free = wq_free_q;

  // Partial-write commit or drop, registered after the merge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wcommit.valid <= 1'b0;
    end else begin
      wcommit.valid <= merge_partial;
    end
  end

  always_ff @(posedge clk) begin
    wcommit.port <= wq_port_q[merge_idx];
    wcommit.tag  <= wq_tag_q[merge_idx];
    wcommit.err  <= merge.status == ECC_UNCORR;
  end

  // Scheduler view
  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq_out
    assign sched.rq_valid[i]   = rq_valid_q[i];
    assign sched.rq_blocked[i] = rq_pred_valid_q[i];
    assign sched.rq_row_hit[i] = rq_hit_q[i];
    assign sched.rq_addr[i]    = rq_addr_q[i];
    assign sched.rq_port[i]    = rq_port_q[i];
    assign sched.rq_lat[i]     = rq_lat_q[i];
    assign sched.rq_aged[i]    = rq_aged_q[i];
    assign sched.rq_promote[i] = rq_promote_q[i];
    assign sched.rq_waiters[i] = rq_waiters_q[i];
    assign sched.rq_pred_wq[i] = rq_pred_valid_q[i] && rq_pred_wq_q[i];
    assign sched.rq_tag[i]     = rq_tag_q[i];
  end

  for (genvar i = 0; i < WQ_DEPTH; i++) begin : g_wq_out
    assign sched.wq_valid[i] = wq_pending[i];
    assign sched.wq_blocked[i] = wq_pred_valid_q[i];
    assign sched.wq_row_hit[i] = wq_hit_q[i];
    assign sched.wq_addr[i] = wq_addr_q[i];
    assign sched.wq_port[i] = wq_port_q[i];
    assign sched.wq_scrub[i] = wq_scrub_q[i];
    assign sched.wq_aged[i] = wq_aged_q[i];
    assign sched.wq_need_rmw_rd[i]   = wq_state_q[i] == WQ_FIRST
        && (wq_partial_q[i] || wq_scrub_q[i]);
    assign sched.wq_wr_ready[i]      = wq_state_q[i] == WQ_MERGED
        || (wq_state_q[i] == WQ_FIRST && !wq_partial_q[i] && !wq_scrub_q[i]);
    assign sched.wq_waits_on_read[i] = wq_pending[i] && wq_waits_read_q[i];
    assign sched.wq_promote[i] = wq_pending[i] && wq_promote_q[i];
    assign sched.wq_waiters[i] = wq_waiters_q[i];
  end

endmodule
