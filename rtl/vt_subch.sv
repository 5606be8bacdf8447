// One subchannel: queues, scheduler with timing and bank state, refresh and ABO,
// power states, and the ECC encoder and decoder between the queues and the PHY.
module vt_subch
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 8,
    parameter int unsigned NUM_RANKS   = 2,
    parameter int unsigned RQ_DEPTH    = 64,
    parameter int unsigned WQ_DEPTH    = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  vt_cfg_t                 cfg,
    input  logic                    enable,

    vt_admit_if.txq                 admit,
    vt_act_if.sched                 act,
    vt_rdtag_if.sched               rdtag,
    vt_rdline_if.ecc                rdline,
    vt_merge_if.txq                 merge,
    vt_wcommit_if.txq               wcommit,
    vt_maint_if                     maint,
    vt_safe_if                      safe,

    output vt_row_slot_t            row_cmd,
    output vt_col_slot_t            col_cmd,
    output logic                    wr_valid,
    output logic [LINE_W-1:0]       wr_data,
    output logic [ECC_LANE_W-1:0]   wr_ecc,
    input  logic                    rd_valid,
    input  logic [LINE_W-1:0]       rd_data,
    input  logic [ECC_LANE_W-1:0]   rd_ecc,
    input  logic                    alert_n,

    output vt_subch_status_t        status,
    output logic                    abo_event,
    output logic                    alert_stuck_event
);

  localparam int unsigned DEBT_W = 4;

  vt_sched_if #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(NUM_RANKS)
  ) queue ();

  // Queues and write buffer
  logic wdb_valid;
  logic [LINE_W-1:0] wdb_data;

  vt_txq #(
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .NUM_RANKS(NUM_RANKS)
  ) u_txq (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .admit    (admit),
      .sched    (queue),
      .merge    (merge),
      .wcommit  (wcommit),
      .wdb_valid(wdb_valid),
      .wdb_data (wdb_data)
  );

  // Scheduler
  vt_sched #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .q      (queue),
      .maint  (maint),
      .act    (act),
      .rdtag  (rdtag),
      .safe   (safe),
      .row_cmd(row_cmd),
      .col_cmd(col_cmd)
  );

  // Refresh and ABO
  logic [NUM_RANKS-1:0] pd_state;
  logic [NUM_RANKS-1:0] sr_state;
  logic [NUM_RANKS-1:0] ref_due;
  logic [NUM_RANKS-1:0] ref_pending;
  logic abo_active;
  logic alert_stuck;
  logic alert_stuck_seen;
  logic [NUM_RANKS-1:0][DEBT_W-1:0] ref_debt;

  vt_refm #(
      .NUM_RANKS(NUM_RANKS)
  ) u_refm (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .maint      (maint),
      .safe       (safe),
      .enable     (enable),
      .alert_n    (alert_n),
      .pd_state   (pd_state),
      .sr_state   (sr_state),
      .ref_due    (ref_due),
      .ref_pending(ref_pending),
      .abo_active (abo_active),
      .alert_stuck(alert_stuck),
      .abo_event  (abo_event),
      .ref_debt   (ref_debt)
  );

  // Power-down and self-refresh
  vt_pwr #(
      .NUM_RANKS(NUM_RANKS)
  ) u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .maint      (maint),
      .enable     (enable),
      .alert_n    (alert_n),
      .abo_active (abo_active),
      .power_hold (safe.state != SAFE_OFF),
      .ref_due    (ref_due),
      .ref_pending(ref_pending),
      .pd_state   (pd_state),
      .sr_state   (sr_state)
  );

  // Write data encode
  vt_ecc_enc u_ecc_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wdb_valid),
      .in_data  (wdb_data),
      .out_valid(wr_valid),
      .out_data (wr_data),
      .out_ecc  (wr_ecc)
  );

  // Read data decode
  vt_ecc_dec u_ecc_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .rd_ecc  (rd_ecc),
      .line    (rdline)
  );

  // Status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alert_stuck_seen <= 1'b0;
    end else begin
      alert_stuck_seen <= alert_stuck;
    end
  end

  assign alert_stuck_event = alert_stuck && !alert_stuck_seen;

  always_comb begin
    status = '0;
    status.pd_state[NUM_RANKS-1:0] = pd_state;
    status.sr_state[NUM_RANKS-1:0] = sr_state;
    status.abo_active = abo_active;
    status.alert_stuck = alert_stuck;
    status.ref_debt_r0 = ref_debt[0];
    if (NUM_RANKS > 1) begin
      status.ref_debt_r1 = ref_debt[NUM_RANKS-1];
    end
  end

endmodule
