// Bus mode of one subchannel: read mode or write drain.
// We count the WQ entries that a drain may issue, correct the registered count
// for the writes past stage 2, and switch the mode on the watermarks, the age
// cap, promotion and read readiness.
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
    input  logic            [RQ_DEPTH-1:0] rq_valid,
    input  logic            [RQ_DEPTH-1:0] rq_blocked,
    input  logic            [RQ_DEPTH-1:0] rq_pred_wq,
    input  logic            [WQ_DEPTH-1:0] wq_valid,
    input  logic            [WQ_DEPTH-1:0] wq_waits_on_read,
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
  logic wq_aged_any;
  logic wq_promote_any;
  logic slot_wr;
  logic slot_wr_q;

  // The count over every WQ entry is too deep to follow the queue inputs in
  // one cycle, so we register it and correct it for the writes that moved on
  // since. The previous cycle's slot write has left the queue, and the writes
  // in the stage 2 and slot registers are still in it although they are past
  // stage 2. An insert or a chain change is seen a cycle late, as if it had
  // come a cycle later.
  //
  // A drain at the high watermark ends once the writes not yet picked reach
  // LOW. Stage 2 picks a write in the same cycle, so the end test counts that
  // pick too. Both compares are formed from registers and the pick only
  // selects between them, which keeps the stage 2 path short.
  logic [COUNT_W-1:0] wq_left;
  logic left_at_low;
  logic left_at_low_after;
  logic drain_low;

  function automatic logic [COUNT_W-1:0] count_ones(logic [WQ_DEPTH-1:0] bits);
    logic [WQ_DEPTH-1:0][COUNT_W-1:0] sum;
    for (int unsigned j = 0; j < WQ_DEPTH; j++) sum[j] = COUNT_W'(bits[j]);
    for (int unsigned step = 1; step < WQ_DEPTH; step = step * 2) begin
      for (int unsigned j = 0; j + step < WQ_DEPTH; j = j + 2 * step) sum[j] = sum[j] + sum[j+step];
    end
    return sum[0];
  endfunction

  assign slot_wr = slot_col.valid && slot_col.cmd == COL_WR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_count_q <= '0;
      slot_wr_q  <= 1'b0;
    end else begin
      wq_count_q <= count_ones(wq_valid & ~wq_waits_on_read);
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
  end

  // Drain triggers
  assign wq_aged_any = |(wq_valid & ~wq_waits_on_read & wq_aged);
  assign wq_promote_any = |(wq_valid & ~wq_waits_on_read & wq_promote);
  assign read_ready = |(rq_valid & ~rq_blocked & ~rq_pred_wq);

  // Mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= MODE_READ;
      drain_high_q <= 1'b0;
    end else if (mode_q == MODE_READ) begin
      if (wq_total != '0 && (wq_total >= cfg.wm_high || !read_ready || wq_aged_any || wq_promote_any)) begin
        mode_q <= MODE_DRAIN;
        drain_high_q <= wq_total >= cfg.wm_high;
      end
    end else begin
      if (drain_low) drain_high_q <= 1'b0;
      if (wq_total == '0
          || !((drain_high_q && !drain_low) || !read_ready || wq_aged_any || wq_promote_any)) begin
        mode_q <= MODE_READ;
        drain_high_q <= 1'b0;
      end
    end
  end

  assign mode = mode_q;

endmodule
