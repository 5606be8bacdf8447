// One subchannel: queues, scheduler with timing and bank state, refresh and ABO,
// power states, and the ECC unit between the queues and the PHY with its patrol scrubber.
module vt_subch
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 8,
    parameter int unsigned NUM_SUBCH   = 2,
    parameter int unsigned SUBCH_INDEX = 0,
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
    vt_maint_if.subch               maint,
    vt_safe_if.subch                safe,

    output vt_row_slot_t            row_cmd,
    output vt_col_slot_t            col_cmd,
    output logic                    wr_valid,
    output logic [LINE_W-1:0]       wr_data,
    output logic [ECC_LANE_W-1:0]   wr_ecc,
    input  logic                    rd_valid,
    input  logic [LINE_W-1:0]       rd_data,
    input  logic [ECC_LANE_W-1:0]   rd_ecc,
    input  logic                    alert_n,

    output logic                    scrub_valid,
    output vt_req_t                 scrub_req,
    input  logic                    scrub_ready,
    input  logic                    scrub_done,
    output logic [31:0]             scrub_addr,
    output logic [31:0]             scrub_passes,

    output vt_subch_status_t        status,
    output logic                    abo_event,
    output logic                    alert_stuck_event
);

  localparam int unsigned DEBT_W = 4;

  // The scheduler, refresh and power units each take their own modport of
  // the maintenance bus, and a modport port can't be handed on under another
  // modport, so they share a local copy that is joined to the port here.
  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint_bus ();

  assign maint_bus.tbl_req       = maint.tbl_req;
  assign maint_bus.tbl_block_act = maint.tbl_block_act;
  assign maint_bus.tbl_close     = maint.tbl_close;
  assign maint_bus.commit_hold   = maint.commit_hold;

  assign maint.abo_req       = maint_bus.abo_req;
  assign maint.ref_req       = maint_bus.ref_req;
  assign maint.ref_urgent    = maint_bus.ref_urgent;
  assign maint.pwr_req       = maint_bus.pwr_req;
  assign maint.abo_block_act = maint_bus.abo_block_act;
  assign maint.abo_close     = maint_bus.abo_close;
  assign maint.ref_block_act = maint_bus.ref_block_act;
  assign maint.ref_close     = maint_bus.ref_close;
  assign maint.pwr_block_act = maint_bus.pwr_block_act;
  assign maint.pwr_close     = maint_bus.pwr_close;
  assign maint.abo_col_allow = maint_bus.abo_col_allow;
  assign maint.row_issued    = maint_bus.row_issued;
  assign maint.col_issued    = maint_bus.col_issued;
  assign maint.rank_closed   = maint_bus.rank_closed;
  assign maint.rank_demand   = maint_bus.rank_demand;
  assign maint.rank_busy     = maint_bus.rank_busy;
  assign maint.lat_wait      = maint_bus.lat_wait;

  // The timing-safe signals are shared the same way
  vt_safe_if #(.NUM_PORTS(NUM_PORTS), .NUM_RANKS(NUM_RANKS)) safe_bus ();

  assign safe_bus.state   = safe.state;
  assign safe_bus.start   = safe.start;
  assign safe_bus.capped  = safe.capped;
  assign safe_bus.zq_busy = safe.zq_busy;

  assign safe.hold_ahead   = safe_bus.hold_ahead;
  assign safe.window_open  = safe_bus.window_open;
  assign safe.period_start = safe_bus.period_start;
  assign safe.window_err   = safe_bus.window_err;
  assign safe.zq_window    = safe_bus.zq_window;
  assign safe.busy         = safe_bus.busy;
  assign safe.slot_err     = safe_bus.slot_err;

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
      .maint  (maint_bus),
      .act    (act),
      .rdtag  (rdtag),
      .safe   (safe_bus),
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
      .maint      (maint_bus),
      .safe       (safe_bus),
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
      .maint      (maint_bus),
      .enable     (enable),
      .alert_n    (alert_n),
      .abo_active (abo_active),
      .power_hold (safe_bus.state != SAFE_OFF),
      .ref_due    (ref_due),
      .ref_pending(ref_pending),
      .pd_state   (pd_state),
      .sr_state   (sr_state)
  );

  // ECC and patrol scrub
  vt_ecc #(
      .NUM_SUBCH  (NUM_SUBCH),
      .NUM_RANKS  (NUM_RANKS),
      .SUBCH_INDEX(SUBCH_INDEX),
      .WQ_DEPTH   (WQ_DEPTH)
  ) u_ecc (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .enable      (enable),
      .wdb_valid   (wdb_valid),
      .wdb_data    (wdb_data),
      .wr_valid    (wr_valid),
      .wr_data     (wr_data),
      .wr_ecc      (wr_ecc),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .rd_ecc      (rd_ecc),
      .rdline      (rdline),
      .scrub_valid (scrub_valid),
      .scrub_req   (scrub_req),
      .scrub_ready (scrub_ready),
      .scrub_done  (scrub_done),
      .scrub_addr  (scrub_addr),
      .scrub_passes(scrub_passes)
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
