// Bus mode of one subchannel: read mode or write drain.
// We count the WQ entries that a drain can write, correct the registered count
// for the writes past stage 2, and switch the mode on the watermarks, the age
// cap, promotion and read readiness. A drain started at HIGH counts its own
// write picks, so writes admitted during the drain cannot stretch it, and
// after a drain a read column command goes before HIGH starts the next one.
module vt_sched_drain
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned RQ_DEPTH = 64,
    parameter int unsigned WQ_DEPTH = 32
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the watermarks are used here
    input  vt_pkg::vt_cfg_t                cfg,
    input  vt_col_pick_t                   w2_col,
    input  vt_col_pick_t                   slot_col,
    // verilator lint_on UNUSEDSIGNAL
    // Reads that can take their next command once the bus is in read mode
    input  logic            [RQ_DEPTH-1:0] rq_ready,
    input  logic            [RQ_DEPTH-1:0] rq_aged,
    // Entries whose WR a drain can issue, and those that can also take their
    // read-modify-write read
    input  logic            [WQ_DEPTH-1:0] wq_writable,
    input  logic            [WQ_DEPTH-1:0] wq_drainable,
    input  logic            [WQ_DEPTH-1:0] wq_aged,
    input  logic            [WQ_DEPTH-1:0] wq_promote,
    input  logic                           pick_write,
    output vt_bus_mode_e                   mode
);

  localparam int unsigned COUNT_W = $clog2(MAX_WQ + 1);

  vt_bus_mode_e mode_q;
  logic drain_high_q;
  logic [COUNT_W-1:0] wq_total;
  logic [1:0] wq_flight;
  logic [COUNT_W-1:0] wq_count_q;
  logic read_ready;
  logic read_aged;
  logic wq_aged_any;
  logic wq_promote_any;
  logic wq_other;
  logic start_high;
  logic slot_wr;
  logic slot_wr_q;
  logic slot_rd;
  logic read_owed_q;

  // The count over every WQ entry is too deep to follow the queue inputs in
  // one cycle, so we register it and correct it for the writes that moved on
  // since. The previous cycle's slot write has left the queue, and the writes
  // in the stage 2 and slot registers are still in it although they are past
  // stage 2. An insert or a chain change is seen a cycle late, as if it had
  // come a cycle later.
  //
  // A drain started at HIGH picks HIGH - LOW writes. It ends earlier once the
  // writable entries not yet picked reach LOW. Stage 2 picks a write in the
  // same cycle, so both end tests count that pick too. The compares are
  // formed from registers and the pick only selects between them, which
  // keeps the stage 2 path short.
  logic [COUNT_W-1:0] wq_left;
  logic left_at_low;
  logic left_at_low_after;
  logic drain_low;
  logic [COUNT_W-1:0] high_left_q;
  logic [COUNT_W-1:0] high_budget;
  logic [COUNT_W-1:0] high_due;
  logic high_done;
  logic high_end;

  // Write picks of the HIGH phase in the stage 2 and slot registers. A pick
  // that stage 3 drops is owed again.
  logic high_pick_q;
  logic high_w2_q;
  logic high_dropped;

  function automatic logic [COUNT_W-1:0] count_ones(logic [WQ_DEPTH-1:0] bits);
    logic [WQ_DEPTH-1:0][COUNT_W-1:0] sum;
    for (int unsigned j = 0; j < WQ_DEPTH; j++) sum[j] = COUNT_W'(bits[j]);
    for (int unsigned step = 1; step < WQ_DEPTH; step = step * 2) begin
      for (int unsigned j = 0; j + step < WQ_DEPTH; j = j + 2 * step) sum[j] = sum[j] + sum[j+step];
    end
    return sum[0];
  endfunction

  assign slot_wr = slot_col.valid && slot_col.cmd == COL_WR;
  assign slot_rd = slot_col.valid && slot_col.cmd == COL_RD && slot_col.src == SRC_QUEUE && !slot_col.from_wq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_count_q <= '0;
      slot_wr_q  <= 1'b0;
    end else begin
      wq_count_q <= count_ones(wq_writable);
      slot_wr_q  <= slot_wr;
    end
  end

  always_comb begin
    wq_flight = 2'(w2_col.valid && w2_col.cmd == COL_WR) + 2'(slot_wr);
    wq_total = (wq_count_q != '0) ? wq_count_q - COUNT_W'(slot_wr_q) : '0;
    wq_left = (wq_total > COUNT_W'(wq_flight)) ? wq_total - COUNT_W'(wq_flight) : '0;
    left_at_low = wq_left <= cfg.wm_low;
    left_at_low_after = (COUNT_W + 1)'(wq_left) <= (COUNT_W + 1)'(cfg.wm_low) + (COUNT_W + 1)'(1);
    drain_low = pick_write ? left_at_low_after : left_at_low;

    high_budget = (cfg.wm_high > cfg.wm_low) ? COUNT_W'(cfg.wm_high - cfg.wm_low) : '0;
    high_due = high_left_q + COUNT_W'(high_dropped);
    high_done = pick_write ? high_due <= COUNT_W'(1) : high_due == '0;
    high_end = drain_low || high_done;
  end

  assign high_dropped = high_w2_q && !slot_wr;

  // Drain triggers
  assign wq_aged_any = |(wq_drainable & wq_aged);
  assign wq_promote_any = |(wq_drainable & wq_promote);
  assign read_ready = |rq_ready;
  assign read_aged = |(rq_ready & rq_aged);
  assign wq_other = (wq_total != '0 && !read_ready) || wq_aged_any || wq_promote_any;
  assign start_high = wq_total != '0 && wq_total >= COUNT_W'(cfg.wm_high) && !(read_owed_q && read_aged);

  // Writes admitted as fast as a drain issues them keep the WQ at HIGH and
  // start each drain right after the last, while the first RD after a drain
  // waits for tWTR. So while a read older than AGE_CAP is ready, HIGH starts
  // no drain until a read column command has gone in read mode or no read is
  // ready.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owed_q <= 1'b0;
    end else if (mode_q == MODE_DRAIN) begin
      read_owed_q <= 1'b1;
    end else if (slot_rd || !read_ready) begin
      read_owed_q <= 1'b0;
    end
  end

  // Mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= MODE_READ;
      drain_high_q <= 1'b0;
      high_left_q <= '0;
      high_pick_q <= 1'b0;
      high_w2_q <= 1'b0;
    end else if (mode_q == MODE_READ) begin
      high_pick_q <= 1'b0;
      high_w2_q   <= 1'b0;
      if (start_high || wq_other) begin
        mode_q <= MODE_DRAIN;
        drain_high_q <= start_high;
        high_left_q <= high_budget;
      end
    end else begin
      high_pick_q <= drain_high_q && !high_end && pick_write;
      high_w2_q   <= high_pick_q;
      if (drain_high_q) begin
        high_left_q <= high_due - COUNT_W'(pick_write && high_due != '0);
      end
      if (high_end) drain_high_q <= 1'b0;
      if (!((drain_high_q && !high_end) || wq_other)) begin
        mode_q <= MODE_READ;
        drain_high_q <= 1'b0;
      end
    end
  end

  assign mode = mode_q;

endmodule
