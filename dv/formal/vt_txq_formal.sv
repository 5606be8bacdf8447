// Formal harness for vt_txq at a few entries and lines, vt_txq_chk bound
module vt_txq_formal
  import vt_pkg::*;
#(
    parameter int unsigned RQ_DEPTH = 2,
    parameter int unsigned WQ_DEPTH = 2,
    parameter int unsigned LINES    = 2
) (
    input logic clk,
    input logic rst_n,

    // admission
    input logic                         admit_valid,
    input logic                         admit_write,
    input logic                         admit_partial,
    input logic                         admit_scrub,
    input logic                         admit_lat,
    input logic [$clog2(LINES + 1)-1:0] admit_line,

    // column command
    input logic                col_valid,
    input logic                col_write,
    input logic                col_from_wq,
    input logic                col_rmw_rd,
    input logic [RQ_IDX_W-1:0] col_rq_idx,
    input logic [WQ_IDX_W-1:0] col_wq_idx,

    // RMW read return
    input logic                          merge_valid,
    input logic           [WQ_IDX_W-1:0] merge_idx,
    input vt_ecc_status_e                merge_status
);

  localparam int unsigned LINE_SEL_W = $clog2(LINES + 1);

  vt_admit_if admit ();
  vt_sched_if #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(1)
  ) sched ();
  vt_merge_if merge ();
  vt_wcommit_if wcommit ();

  vt_cfg_t cfg;
  logic wdb_valid;
  logic [LINE_W-1:0] wdb_data;

  // Ages cap at once and the write latency is the shortest, which keeps the
  // counters small. Ordering does not depend on either.
  always_comb begin
    cfg = '0;
    cfg.phy_wrlat = 4'd3;
  end

  // Lines: two rows of bank 0, and a row of bank 1 when LINES is 3
  function automatic vt_line_addr_t line_addr(logic [LINE_SEL_W-1:0] line);
    vt_line_addr_t addr;
    addr = '0;
    addr.row = ROW_W'(line[0]);
    addr.bank = BA_W'(line >> 1);
    return addr;
  endfunction

  // Admission
  always_comb begin
    admit.valid = admit_valid;
    admit.req = '0;
    admit.req.write = admit_write;
    admit.req.partial = admit_partial;
    admit.req.scrub = admit_scrub;
    admit.req.lat_class = admit_lat;
    admit.req.addr = line_addr(admit_line);
    admit.data = '0;
    admit.strb = '0;
  end

  // Commands: no row commands, so every entry stays a row miss
  always_comb begin
    sched.bank_open = '0;
    sched.bank_row = '0;
    sched.row_issued = '0;
    sched.col_issued = '0;
    sched.col_issued.valid = col_valid;
    sched.col_issued.cmd = col_write ? COL_WR : COL_RD;
    sched.col_from_wq = col_from_wq;
    sched.col_rmw_rd = col_rmw_rd;
    sched.col_rq_idx = col_rq_idx;
    sched.col_wq_idx = col_wq_idx;
  end

  always_comb begin
    merge.valid  = merge_valid;
    merge.wq_idx = merge_idx;
    merge.data   = '0;
    merge.status = merge_status;
  end

  vt_txq #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(1)
  ) u_txq (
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

  // RMW reads out, each answered by one merge at least a cycle later
  logic [WQ_DEPTH-1:0] rmw_out;
  logic rmw_issue;

  assign rmw_issue = col_valid && !col_write && col_from_wq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rmw_out <= '0;
    end else begin
      for (int unsigned i = 0; i < WQ_DEPTH; i++) begin
        if (rmw_issue && col_wq_idx == WQ_IDX_W'(i)) rmw_out[i] <= 1'b1;
        else if (merge_valid && merge_idx == WQ_IDX_W'(i)) rmw_out[i] <= 1'b0;
      end
    end
  end

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Admission and scheduler contracts
  always_comb begin
    if (!started) assume (!rst_n);
    assume (admit_line < LINE_SEL_W'(LINES));

    if (admit_valid && (admit_write || admit_scrub)) assume (admit.wq_free != '0);
    if (admit_valid && !(admit_write || admit_scrub)) assume (admit.rq_free != '0);

    assume (col_rq_idx < RQ_IDX_W'(RQ_DEPTH) && col_wq_idx < WQ_IDX_W'(WQ_DEPTH));
    if (col_valid && !col_write && !col_from_wq) begin
      assume (sched.rq_valid[col_rq_idx] && !sched.rq_blocked[col_rq_idx]);
    end
    if (col_valid && !col_write && col_from_wq) begin
      assume (col_rmw_rd && sched.wq_need_rmw_rd[col_wq_idx] && !sched.wq_blocked[col_wq_idx]);
    end
    if (col_valid && col_write) begin
      assume (col_from_wq && sched.wq_wr_ready[col_wq_idx] && !sched.wq_blocked[col_wq_idx]);
    end

    assume (merge_idx < WQ_IDX_W'(WQ_DEPTH));
    if (merge_valid) assume (rmw_out[merge_idx]);
  end

endmodule
