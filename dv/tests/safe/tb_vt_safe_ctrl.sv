// Flat-port wrapper around the timing-safe sequencer and the windows of one subchannel
module tb_vt_safe_ctrl
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic             timing_safe,
    input logic [TCK_W-1:0] t_rfc,
    input logic [CYC_W-1:0] t_refi_cyc,
    input logic [CYC_W-1:0] cadence_cyc,
    input logic [      1:0] rfm_count,
    input logic [      7:0] lead,
    input logic [CYC_W-1:0] ref_offset,
    input logic [CYC_W-1:0] ref_len,
    input logic [CYC_W-1:0] rfm_offset,
    input logic [CYC_W-1:0] rfm_len,

    // Subchannel reports
    input logic              queues_empty,
    input logic              engine_busy,
    input logic              row_valid,
    input logic [       3:0] row_cmd,
    input logic [RANK_W-1:0] row_rank,

    // Sequencer and window outputs
    output logic [          1:0] state,
    output logic                 start,
    output logic                 window_open,
    output logic                 hold_ahead,
    output logic                 window_active,
    output logic                 req_valid,
    output logic [          3:0] req_cmd,
    output logic [   RANK_W-1:0] req_rank,
    output logic [NUM_RANKS-1:0] claim
);

  vt_cfg_t cfg;
  vt_row_slot_t row_issued;
  vt_subch_status_t status;
  vt_maint_req_t req;
  vt_safe_state_e safe_state;
  // verilator lint_off UNUSEDSIGNAL
  logic [PORT_W-1:0] admit_port;
  vt_safe_status_t safe_status;
  logic zq_hold;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    cfg = '0;
    cfg.timing_safe = timing_safe;
    cfg.timing.t_rfc = t_rfc;
    cfg.timing.t_refi_cyc = t_refi_cyc;
    cfg.cadence_cyc = cadence_cyc;
    cfg.rfm_count = rfm_count;
    cfg.safe.lead = lead;
    cfg.safe.ref_offset = ref_offset;
    cfg.safe.ref_len = ref_len;
    cfg.safe.rfm_offset = rfm_offset;
    cfg.safe.rfm_len = rfm_len;

    row_issued = '0;
    row_issued.valid = row_valid;
    row_issued.cmd = vt_row_cmd_e'(row_cmd);
    row_issued.rank = row_rank;

    status = '0;
  end

  vt_safe_if #(
      .NUM_PORTS(8),
      .NUM_RANKS(NUM_RANKS)
  ) safe[1] ();

  assign safe[0].busy = engine_busy;
  assign safe[0].slot_err = 1'b0;
  assign safe[0].zq_busy = 1'b0;
  assign safe[0].capped = '0;

  vt_safe_ctrl #(
      .NUM_PORTS(8),
      .NUM_SUBCH(1)
  ) u_ctrl (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .init_done   (1'b1),
      .queues_empty(queues_empty),
      .subch_status(status),
      .row_issued  (row_issued),
      .err_clear   (1'b0),
      .safe        (safe),
      .state       (safe_state),
      .admit_port  (admit_port),
      .status      (safe_status),
      .zq_hold     (zq_hold)
  );

  vt_refm_window #(
      .NUM_RANKS(NUM_RANKS)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .safe      (safe[0]),
      .row_issued(row_issued),
      .abo_hold  (1'b0),
      .active    (window_active),
      .req       (req),
      .claim     (claim)
  );

  assign state = safe_state;
  assign start = safe[0].start;
  assign window_open = safe[0].window_open;
  assign hold_ahead = safe[0].hold_ahead;
  assign req_valid = req.valid;
  assign req_cmd = req.row_cmd;
  assign req_rank = req.rank;

endmodule
