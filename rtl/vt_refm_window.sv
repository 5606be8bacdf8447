// Timing-safe maintenance windows of one subchannel.
// REF windows open every T_REFI and RFM windows every CADENCE cycles from their
// offsets. The schedule runs on the slot engine's launch time, four cycles ahead
// of the command slots, so hold_ahead stops exactly the slots whose ACT would
// fall in the window. LEAD cycles after the opening the window claims every rank
// and issues its REFab or RFMab through the maintenance path.
module vt_refm_window
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    vt_safe_if.refm safe,

    // verilator lint_off UNUSEDSIGNAL
    // Only the command and rank are compared
    input  vt_row_slot_t                  row_issued,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          abo_hold,
    output logic                          active,
    output vt_maint_req_t                 req,
    output logic          [NUM_RANKS-1:0] claim
);

  // Launch look-ahead of the slot engine, and the claim settling time of the
  // maintenance path (rank_closed may lag a claim by four cycles)
  localparam int unsigned AHEAD = 4;
  localparam int unsigned CLAIM_SETTLE = 4;
  localparam int unsigned CMD_W = 4;

  typedef enum logic {
    WIN_REF = 1'b0,
    WIN_RFM = 1'b1
  } vt_win_kind_e;

  function automatic logic [CYC_W-1:0] first_wait(logic [CYC_W-1:0] offset);
    return (offset > CYC_W'(AHEAD)) ? offset - CYC_W'(AHEAD) : '0;
  endfunction

  // RFM_COUNT 0: 1, 1: 2, 2 and 3: 4 per rank
  logic [CMD_W-1:0] rfm_cmds;
  always_comb begin
    unique case (cfg.rfm_count)
      2'd0:    rfm_cmds = CMD_W'(NUM_RANKS);
      2'd1:    rfm_cmds = CMD_W'(2 * NUM_RANKS);
      default: rfm_cmds = CMD_W'(4 * NUM_RANKS);
    endcase
  end

  // Window timers
  logic [CYC_W-1:0] ref_wait;
  logic [CYC_W-1:0] rfm_wait;
  logic ref_due;
  logic rfm_due;
  logic ref_pending;
  logic rfm_pending;

  assign ref_due = active && ref_wait == '0;
  assign rfm_due = active && rfm_wait == '0;

  // Open window
  logic open;
  vt_win_kind_e kind;
  logic [CYC_W-1:0] count;
  logic claimed;
  logic [CLAIM_SETTLE-1:0] settle;
  logic [CMD_W-1:0] cmds_left;
  logic [RANK_W-1:0] cmd_rank;
  logic issued;
  logic done;
  logic [CYC_W-1:0] length;
  logic open_next;
  logic late_err;
  logic clash_err;

  assign length = (kind == WIN_REF) ? cfg.safe.ref_len : cfg.safe.rfm_len;
  assign done = !claimed && cmds_left == '0 && !safe.zq_busy;
  assign issued = req.valid && row_issued.valid && row_issued.cmd == req.row_cmd && row_issued.rank == req.rank;
  assign open_next = active && safe.state != SAFE_OFF && !open && (ref_pending || rfm_pending || ref_due || rfm_due);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      ref_wait    <= '0;
      rfm_wait    <= '0;
      ref_pending <= 1'b0;
      rfm_pending <= 1'b0;
      open        <= 1'b0;
      kind        <= WIN_REF;
      count       <= '0;
      claimed     <= 1'b0;
      settle      <= '0;
      cmds_left   <= '0;
      cmd_rank    <= '0;
      late_err    <= 1'b0;
      clash_err   <= 1'b0;
    end else begin
      late_err  <= 1'b0;
      clash_err <= 1'b0;

      if (safe.start) begin
        active      <= 1'b1;
        ref_wait    <= first_wait(cfg.safe.ref_offset);
        rfm_wait    <= first_wait(cfg.safe.rfm_offset);
        ref_pending <= 1'b0;
        rfm_pending <= 1'b0;
      end else if (safe.state == SAFE_OFF && !open) begin
        active      <= 1'b0;
        ref_pending <= 1'b0;
        rfm_pending <= 1'b0;
      end else if (active) begin
        ref_wait <= ref_due ? cfg.timing.t_refi_cyc - 1'b1 : ref_wait - 1'b1;
        rfm_wait <= rfm_due ? cfg.cadence_cyc - 1'b1 : rfm_wait - 1'b1;
        if (ref_due) ref_pending <= 1'b1;
        if (rfm_due) rfm_pending <= 1'b1;
        if ((open && (ref_due || rfm_due)) || (ref_due && rfm_due)) clash_err <= 1'b1;
      end

      // Opening, REF first when both are due
      if (open_next) begin
        open  <= 1'b1;
        count <= CYC_W'(1);
        if (ref_pending || ref_due) begin
          kind        <= WIN_REF;
          cmds_left   <= CMD_W'(NUM_RANKS);
          ref_pending <= 1'b0;
        end else begin
          kind        <= WIN_RFM;
          cmds_left   <= rfm_cmds;
          rfm_pending <= 1'b0;
        end
        cmd_rank <= '0;
      end else if (open) begin
        count <= count + 1'b1;
        if (count + 1'b1 == CYC_W'(cfg.safe.lead) + CYC_W'(AHEAD) && cmds_left != '0) begin
          claimed <= 1'b1;
          settle  <= '1;
        end else if (claimed) begin
          settle <= settle >> 1;
        end
        if (issued) begin
          cmds_left <= cmds_left - 1'b1;
          if (NUM_RANKS > 1) cmd_rank <= cmd_rank + 1'b1;
          if (cmds_left == CMD_W'(1)) claimed <= 1'b0;
        end
        if (count + 1'b1 >= length) begin
          if (done) open <= 1'b0;
          else if (count + 1'b1 == length) late_err <= 1'b1;
        end
      end
    end
  end

  // Commands: REFab to each rank in turn, or the RFMab of every rank interleaved
  always_comb begin
    req         = '0;
    req.valid   = claimed && settle == '0 && cmds_left != '0 && !abo_hold;
    req.slot    = MAINT_ROW;
    req.row_cmd = (kind == WIN_REF) ? ROW_REFAB : ROW_RFMAB;
    req.rank    = cmd_rank;
  end

  assign claim = claimed ? '1 : '0;

  assign safe.hold_ahead = open_next || open;
  // A window that opens in this cycle, pending or due, counts as open, so
  // leaving never reaches off with a window about to run
  assign safe.window_open = open || claimed || open_next;
  // The cap period turns over when the RFM window opens at the command slots,
  // AHEAD cycles after it opens here
  logic [AHEAD-1:0] period_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q <= '0;
    end else begin
      period_q <= {period_q[AHEAD-2:0], open_next && !(ref_pending || ref_due)};
    end
  end

  assign safe.period_start = period_q[AHEAD-1];
  assign safe.window_err   = late_err || clash_err;
  assign safe.zq_window    = open && kind == WIN_REF && !claimed && cmds_left == '0;

endmodule
