// Timing-safe mode sequencer, shared by the subchannels.
// Entering stops admission, lets the queues drain under normal scheduling, has
// the slot engines close every row and waits for every rank's refresh debt to be
// paid and the last refresh to end. The frame and the windows of subchannel k
// then start k cycles after the mode turns on. Leaving stops admission and lets
// the frame run until the slot engines are idle, no window is open, pending or
// due, and the last slot read has returned. An engine is idle once its queues
// are empty or a whole frame found nothing to pick, and normal scheduling then
// serves what is left.
module vt_safe_ctrl
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 8,
    parameter  int unsigned NUM_SUBCH  = 2,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic init_done,

    input logic             [NUM_SUBCH-1:0] queues_empty,
    input vt_subch_status_t [NUM_SUBCH-1:0] subch_status,
    input vt_row_slot_t     [NUM_SUBCH-1:0] row_issued,
    input logic                             err_clear,

    vt_safe_if.ctrl safe[NUM_SUBCH],

    // Admission: state and the port whose cycle it is
    output vt_safe_state_e                   state,
    output logic            [PORT_IDX_W-1:0] admit_port,
    output vt_safe_status_t                  status,
    output logic                             zq_hold
);

  localparam int unsigned SETTLE_W = TCK_W - PHASE_W + 2;
  localparam logic [SETTLE_W-1:0] SETTLE_MARGIN = SETTLE_W'(16);

  // Subchannel reports
  logic [NUM_SUBCH-1:0] window_open;
  logic [NUM_SUBCH-1:0] engine_busy;
  logic [NUM_SUBCH-1:0] error_event;
  logic [NUM_SUBCH-1:0] settled;
  logic [NUM_SUBCH-1:0] refresh_issued;
  logic [NUM_SUBCH-1:0] start_q;
  logic [NUM_SUBCH-1:0] zq_window;
  logic [NUM_SUBCH-1:0] zq_busy;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch
    assign window_open[k] = safe[k].window_open;
    assign engine_busy[k] = safe[k].busy;
    assign error_event[k] = safe[k].slot_err || safe[k].window_err;
    assign zq_window[k] = safe[k].zq_window;
    assign zq_busy[k] = safe[k].zq_busy;
    assign refresh_issued[k] = row_issued[k].valid &&
        (row_issued[k].cmd == ROW_REFAB || row_issued[k].cmd == ROW_REFSB);
    assign settled[k] = queues_empty[k] && !engine_busy[k] && !subch_status[k].abo_active && !zq_busy[k] &&
        subch_status[k].ref_debt_r0 == '0 && subch_status[k].ref_debt_r1 == '0 &&
        subch_status[k].pd_state == '0 && subch_status[k].sr_state == '0;
    assign safe[k].state = state;
    assign safe[k].start = start_q[k];
  end

  // Entry waits out the last refresh, so the first slots never meet a tRFC
  logic [SETTLE_W-1:0] settle_len;
  logic [SETTLE_W-1:0] settle_q;
  logic [LONG_CYC_W-1:0] entry_count;
  logic [PORT_IDX_W-1:0] tau_q;
  logic [LONG_CYC_W-1:0] entry_cyc_q;
  logic [MAX_SUBCH-1:0] config_err_q;
  logic leave_done;

  assign settle_len = SETTLE_W'((cfg.timing.t_rfc + TCK_W'(PHASES - 1)) >> PHASE_W) + SETTLE_MARGIN;
  // The engines report their own queues, so a request that no slot can take
  // does not hold leaving
  assign leave_done = !(|engine_busy) && !(|window_open);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= SAFE_OFF;
      settle_q     <= '0;
      entry_count  <= '0;
      tau_q        <= '0;
      start_q      <= '0;
      entry_cyc_q  <= '0;
      config_err_q <= '0;
    end else begin
      start_q <= '0;
      tau_q   <= tau_q + 1'b1;
      for (int unsigned k = 1; k < NUM_SUBCH; k++) start_q[k] <= start_q[k-1];

      unique case (state)
        SAFE_OFF: begin
          if (cfg.timing_safe && init_done) begin
            state       <= SAFE_ENTERING;
            settle_q    <= settle_len;
            entry_count <= LONG_CYC_W'(1);
          end
        end

        SAFE_ENTERING: begin
          if (entry_count != '1) entry_count <= entry_count + 1'b1;
          if (!cfg.timing_safe) begin
            state <= SAFE_OFF;
          end else if (!(&settled) || |refresh_issued) begin
            settle_q <= settle_len;
          end else if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else begin
            state       <= SAFE_ON;
            tau_q       <= '0;
            start_q[0]  <= 1'b1;
            entry_cyc_q <= entry_count;
          end
        end

        SAFE_ON: begin
          if (!cfg.timing_safe) state <= SAFE_LEAVING;
        end

        default: begin
          if (leave_done) state <= SAFE_OFF;
        end
      endcase

      for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
        if (error_event[k]) config_err_q[k] <= 1'b1;
        else if (err_clear) config_err_q[k] <= 1'b0;
      end
    end
  end

  assign admit_port = tau_q;

  // Outside off, a ZQ run starts only when every subchannel has a REF window
  // open with its refreshes done
  assign zq_hold = state != SAFE_OFF && !(&zq_window);
  assign status = '{state: state, config_err: config_err_q, entry_cyc: entry_cyc_q};

endmodule
