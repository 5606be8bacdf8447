// Flat-port testbench wrapper around vt_refm and vt_pwr of one subchannel
module tb_refm
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic alert_n,

    // Configuration fields in use
    input logic             refsb_mode,
    input logic             pd_en,
    input logic             sr_en,
    input logic [      1:0] rfm_count,
    input logic [      3:0] alert_lat,
    input logic [      3:0] ref_postpone,
    input logic [      3:0] ref_pullin,
    input logic [CYC_W-1:0] abo_drain_cyc,
    input logic [CYC_W-1:0] abo_stuck_cyc,
    input logic [CYC_W-1:0] pd_idle_cyc,
    input logic [CYC_W-1:0] sr_idle_cyc,
    input logic [CYC_W-1:0] t_refi_cyc,
    input logic [CYC_W-1:0] t_refisb_cyc,
    input logic [TCK_W-1:0] t_rfm,
    input logic [TCK_W-1:0] t_rp,
    input logic [TCK_W-1:0] t_wrp,
    input logic [CYC_W-1:0] cadence_cyc,
    input logic [      7:0] safe_lead,
    input logic [CYC_W-1:0] ref_offset,
    input logic [CYC_W-1:0] ref_len,
    input logic [CYC_W-1:0] rfm_offset,
    input logic [CYC_W-1:0] rfm_len,

    // Timing-safe mode sequencer side
    input  logic [1:0] safe_state,
    input  logic       safe_start,
    output logic       window_open,
    output logic       window_err,

    // Scheduler side
    input logic                    row_valid,
    input logic [             3:0] row_cmd,
    input logic [      RANK_W-1:0] row_rank,
    input logic [        BA_W-1:0] row_bank,
    input logic [     PHASE_W-1:0] row_phase,
    input logic [   NUM_RANKS-1:0] rank_closed,
    input logic [   NUM_RANKS-1:0] rank_demand,
    input logic [   NUM_RANKS-1:0] rank_busy,
    input logic [NUM_RANKS*32-1:0] lat_bank,
    input logic [NUM_RANKS*32-1:0] lat_left,
    input logic                    commit_hold,

    // Requests and claims
    output logic                 abo_req_valid,
    output logic [          3:0] abo_req_cmd,
    output logic [   RANK_W-1:0] abo_req_rank,
    output logic                 ref_req_valid,
    output logic [          3:0] ref_req_cmd,
    output logic [   RANK_W-1:0] ref_req_rank,
    output logic [     BA_W-1:0] ref_req_bank,
    output logic                 ref_urgent,
    output logic                 pwr_req_valid,
    output logic [          3:0] pwr_req_cmd,
    output logic [   RANK_W-1:0] pwr_req_rank,
    output logic [NUM_RANKS-1:0] abo_block_act,
    output logic [NUM_RANKS-1:0] abo_close,
    output logic [NUM_RANKS-1:0] ref_block_act,
    output logic [NUM_RANKS-1:0] ref_close,
    output logic [NUM_RANKS-1:0] pwr_block_act,
    output logic [NUM_RANKS-1:0] pwr_close,
    output logic                 abo_col_allow,
    output logic [NUM_RANKS-1:0] abo_col_drive,

    // Status
    output logic                   abo_active,
    output logic                   alert_stuck,
    output logic                   abo_event,
    output logic [NUM_RANKS*4-1:0] ref_debt,
    output logic [  NUM_RANKS-1:0] pd_state,
    output logic [  NUM_RANKS-1:0] sr_state,
    output logic [  NUM_RANKS-1:0] ref_due,
    output logic [  NUM_RANKS-1:0] ref_pending
);

  vt_cfg_t cfg;
  logic [NUM_RANKS-1:0][3:0] debt_status;

  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint ();

  always_comb begin
    cfg                     = '0;
    cfg.refsb_mode          = refsb_mode;
    cfg.pd_en               = pd_en;
    cfg.sr_en               = sr_en;
    cfg.rfm_count           = rfm_count;
    cfg.alert_lat           = alert_lat;
    cfg.ref_postpone        = ref_postpone;
    cfg.ref_pullin          = ref_pullin;
    cfg.abo_drain_cyc       = abo_drain_cyc;
    cfg.abo_stuck_cyc       = abo_stuck_cyc;
    cfg.pd_idle_cyc         = pd_idle_cyc;
    cfg.sr_idle_cyc         = sr_idle_cyc;
    cfg.timing.t_refi_cyc   = t_refi_cyc;
    cfg.timing.t_refisb_cyc = t_refisb_cyc;
    cfg.timing.t_rfm        = t_rfm;
    cfg.timing.t_rp         = t_rp;
    cfg.timing.t_wrp        = t_wrp;
    cfg.cadence_cyc         = cadence_cyc;
    cfg.safe.lead           = safe_lead;
    cfg.safe.ref_offset     = ref_offset;
    cfg.safe.ref_len        = ref_len;
    cfg.safe.rfm_offset     = rfm_offset;
    cfg.safe.rfm_len        = rfm_len;
  end

  // Scheduler side of the interface
  always_comb begin
    maint.row_issued       = '0;
    maint.row_issued.valid = row_valid;
    maint.row_issued.cmd   = vt_row_cmd_e'(row_cmd);
    maint.row_issued.rank  = row_rank;
    maint.row_issued.bank  = row_bank;
    maint.row_issued.phase = row_phase;
  end
  assign maint.col_issued  = '0;
  assign maint.rank_closed = rank_closed;
  assign maint.rank_demand = rank_demand;
  assign maint.rank_busy   = rank_busy;
  assign maint.lat_bank    = lat_bank;
  assign maint.lat_left    = lat_left;
  always_comb begin
    maint.lat_wait = '0;
    for (int b = 0; b < NUM_RANKS * 32; b++) begin
      if (lat_bank[b]) maint.lat_wait[b/32][b%4] = 1'b1;
    end
  end
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_lat_any
    assign maint.lat_any[r] = |lat_bank[32*r+:32];
  end
  assign maint.tbl_req       = '0;
  assign maint.tbl_block_act = {NUM_RANKS{commit_hold}};
  assign maint.tbl_close     = {NUM_RANKS{commit_hold}};
  assign maint.commit_hold   = commit_hold;

  vt_safe_if #(.NUM_RANKS(NUM_RANKS)) safe ();

  assign safe.state   = vt_safe_state_e'(safe_state);
  assign safe.start   = safe_start;
  assign safe.zq_busy = 1'b0;
  assign window_open  = safe.window_open;
  assign window_err   = safe.window_err;

  vt_refm #(
      .NUM_RANKS(NUM_RANKS)
  ) u_refm (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .maint      (maint.refm),
      .safe       (safe.refm),
      .enable     (enable),
      .alert_n    (alert_n),
      .pd_state   (pd_state),
      .sr_state   (sr_state),
      .ref_due    (ref_due),
      .ref_pending(ref_pending),
      .abo_active (abo_active),
      .alert_stuck(alert_stuck),
      .abo_event  (abo_event),
      .ref_debt   (debt_status)
  );

  vt_pwr #(
      .NUM_RANKS(NUM_RANKS)
  ) u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .maint      (maint.pwr),
      .enable     (enable),
      .alert_n    (alert_n),
      .abo_active (abo_active),
      .power_hold (1'b0),
      .ref_due    (ref_due),
      .ref_pending(ref_pending),
      .pd_state   (pd_state),
      .sr_state   (sr_state)
  );

  assign ref_debt      = debt_status;
  assign abo_req_valid = maint.abo_req.valid;
  assign abo_req_cmd   = maint.abo_req.row_cmd;
  assign abo_req_rank  = maint.abo_req.rank;
  assign ref_req_valid = maint.ref_req.valid;
  assign ref_req_cmd   = maint.ref_req.row_cmd;
  assign ref_req_rank  = maint.ref_req.rank;
  assign ref_req_bank  = maint.ref_req.bank;
  assign ref_urgent    = maint.ref_urgent;
  assign pwr_req_valid = maint.pwr_req.valid;
  assign pwr_req_cmd   = maint.pwr_req.row_cmd;
  assign pwr_req_rank  = maint.pwr_req.rank;
  assign abo_block_act = maint.abo_block_act;
  assign abo_close     = maint.abo_close;
  assign ref_block_act = maint.ref_block_act;
  assign ref_close     = maint.ref_close;
  assign pwr_block_act = maint.pwr_block_act;
  assign pwr_close     = maint.pwr_close;
  assign abo_col_allow = maint.abo_col_allow;
  assign abo_col_drive = maint.abo_col_drive;

endmodule
