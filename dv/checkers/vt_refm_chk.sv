// Refresh debt bound, ABO ACT gate and power-state copy of vt_refm
module vt_refm_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned DEBT_W    = 6
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input vt_cfg_t                                  cfg,
    input logic                                     enable,
    input logic                                     alert_n,
    input logic         [NUM_RANKS-1:0]             sr_state,
    input logic         [NUM_RANKS-1:0]             pd_state,
    input logic         [NUM_RANKS-1:0]             power_down,
    input logic         [NUM_RANKS-1:0]             self_refresh,
    input logic         [NUM_RANKS-1:0][DEBT_W-1:0] debt,
    input vt_row_slot_t                             row_issued,
    input logic         [NUM_RANKS-1:0]             abo_block_act
);

  localparam int unsigned RFM_SEEN_W = 3;
  localparam int unsigned RUN_W = TCK_W - PHASE_W + 1;

  logic                                  debt_ok;
  logic                                  armed;
  logic                                  pending;
  logic                                  start;
  logic                                  rfm_issued;
  logic [ NUM_RANKS-1:0]                 rfm_rank;
  logic [ NUM_RANKS-1:0]                 served;
  logic [ NUM_RANKS-1:0][RFM_SEEN_W-1:0] rfm_seen;
  logic [ NUM_RANKS-1:0][RFM_SEEN_W-1:0] rfm_seen_next;
  logic [ NUM_RANKS-1:0]                 rank_done;
  logic [RFM_SEEN_W-1:0]                 rfm_num;
  logic                                  gate_needed;
  logic                                  gate_ok;
  logic                                  low_ok;
  logic [ NUM_RANKS-1:0][     RUN_W-1:0] run_left;
  logic                                  power_ok;

  // Debt bound
  always_comb begin
    debt_ok = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if ($signed(debt[r]) > $signed(DEBT_W'(cfg.ref_postpone))) debt_ok = 1'b0;
    end
  end

  // Gate model: from an alert seen with alert_n high since the last RFM and the
  // last alert, until every rank not in self-refresh has had its RFMs. An RFMab
  // still in its tRFM at the alert is the first of them.
  always_comb begin
    unique case (cfg.rfm_count)
      2'd0:    rfm_num = RFM_SEEN_W'(1);
      2'd1:    rfm_num = RFM_SEEN_W'(2);
      default: rfm_num = RFM_SEEN_W'(4);
    endcase
  end

  assign rfm_issued = row_issued.valid && row_issued.cmd == ROW_RFMAB;
  assign start      = enable && !alert_n && armed && !pending;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfm_rank[r]      = rfm_issued && row_issued.rank == RANK_W'(r);
      rfm_seen_next[r] = start ? RFM_SEEN_W'(run_left[r] != '0) : rfm_seen[r];
      if (rfm_rank[r] && rfm_seen_next[r] != '1) rfm_seen_next[r] = rfm_seen_next[r] + 1'b1;
      rank_done[r] = rfm_seen_next[r] >= rfm_num || sr_state[r] || (start ? 1'b0 : !served[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed    <= 1'b1;
      pending  <= 1'b0;
      served   <= '0;
      rfm_seen <= '0;
      run_left <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rfm_rank[r]) begin
          run_left[r] <= RUN_W'(({1'b0, cfg.timing.t_rfm} + TCK_W'(row_issued.phase) + TCK_W'(PHASES - 1)) >>
                                PHASE_W) - 1'b1;
        end else if (run_left[r] != '0) begin
          run_left[r] <= run_left[r] - 1'b1;
        end
      end
      if (rfm_issued || start) armed <= 1'b0;
      else if (alert_n) armed <= 1'b1;
      if (start) served <= ~sr_state;
      rfm_seen <= rfm_seen_next;
      if (start || pending) pending <= !(&rank_done);
    end
  end

  assign gate_needed = start || pending;
  assign gate_ok     = !gate_needed || &abo_block_act;
  assign low_ok      = !(enable && !alert_n) || &abo_block_act;
  assign power_ok    = power_down == pd_state && self_refresh == sr_state;

`ifdef FORMAL
  // One-expression forms for Yosys, which reads no implication
  f_debt_bound :
  assert property (@(posedge clk) !rst_n || !enable || debt_ok);
  f_abo_gate :
  assert property (@(posedge clk) !rst_n || gate_ok);
  f_alert_low_gate :
  assert property (@(posedge clk) !rst_n || low_ok);
  f_power_copy :
  assert property (@(posedge clk) !rst_n || power_ok);
`else
  a_debt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> debt_ok)
  else $error("refresh debt above REF_CFG.POSTPONE");

  a_abo_gate :
  assert property (@(posedge clk) disable iff (!rst_n) gate_needed |-> &abo_block_act)
  else $error("ACT allowed between an alert and the end of its RFMs");

  a_alert_low_gate :
  assert property (@(posedge clk) disable iff (!rst_n) (enable && !alert_n) |-> &abo_block_act)
  else $error("ACT allowed while alert_n is low");

  a_power_copy :
  assert property (@(posedge clk) disable iff (!rst_n) power_ok)
  else $error("power-state copy differs from pd_state or sr_state");
`endif

endmodule

bind vt_refm vt_refm_chk #(
    .NUM_RANKS(NUM_RANKS),
    .DEBT_W   (DEBT_W)
) u_vt_refm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg),
    .enable       (enable),
    .alert_n      (alert_n),
    .sr_state     (sr_state),
    .pd_state     (pd_state),
    .power_down   (power_down),
    .self_refresh (self_refresh),
    .debt         (debt),
    .row_issued   (maint.row_issued),
    .abo_block_act(maint.abo_block_act)
);
