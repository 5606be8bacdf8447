// vt_init testbench top: flat ports for the scheduler, MRR and status sides
module tb_init
  import vt_pkg::*;
  import vt_ecc_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32,
    parameter int unsigned ROB_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq,

    output logic dram_reset_n,
    input  logic phy_ready,

    output logic [$bits(vt_timing_t)-1:0] cfg_timing,
    output logic                          cfg_traffic_en,
    output logic                          init_done,
    output logic [                  19:0] cfg_capacity_mb,

    // Scheduler side, flattened per subchannel
    output logic [NUM_SUBCH-1:0]                tbl_valid,
    output logic [NUM_SUBCH-1:0]                tbl_slot,
    output logic [NUM_SUBCH-1:0][          3:0] tbl_row_cmd,
    output logic [NUM_SUBCH-1:0][          1:0] tbl_col_cmd,
    output logic [NUM_SUBCH-1:0]                tbl_rank,
    output logic [NUM_SUBCH-1:0][          7:0] tbl_ma,
    output logic [NUM_SUBCH-1:0][          7:0] tbl_op,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] tbl_block_act,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] tbl_close,
    input  logic [NUM_SUBCH-1:0]                row_valid,
    input  logic [NUM_SUBCH-1:0][          3:0] row_cmd,
    input  logic [NUM_SUBCH-1:0]                row_rank,
    input  logic [NUM_SUBCH-1:0]                col_valid,
    input  logic [NUM_SUBCH-1:0][          1:0] col_cmd,
    input  logic [NUM_SUBCH-1:0]                col_rank,
    input  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_closed,

    input logic       mrr_valid,
    input logic [7:0] mrr_data,

    // Unit status
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] pd_state,
    input logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] sr_state,
    input logic [NUM_SUBCH-1:0]                abo_active,
    input logic [NUM_SUBCH-1:0]                alert_stuck,

    input  logic [NUM_SUBCH-1:0][31:0] ecc_ce_count,
    input  logic [NUM_SUBCH-1:0][31:0] ecc_ue_count,
    input  logic [NUM_SUBCH-1:0]       ecc_ce_valid,
    input  logic [NUM_SUBCH-1:0][27:0] ecc_ce_addr,
    input  logic [NUM_SUBCH-1:0][63:0] ecc_ce_syndrome,
    input  logic [NUM_SUBCH-1:0]       ecc_ue_valid,
    input  logic [NUM_SUBCH-1:0][27:0] ecc_ue_addr,
    input  logic [NUM_SUBCH-1:0][63:0] ecc_ue_syndrome,
    input  logic [NUM_SUBCH-1:0]       ecc_ce_irq,
    input  logic [NUM_SUBCH-1:0]       ecc_ue_irq,
    output logic [NUM_SUBCH-1:0]       ecc_clear,

    input logic [NUM_PORTS-1:0][31:0] qos_act_count,
    input logic [NUM_PORTS-1:0][31:0] qos_abo_cost,
    input logic [NUM_PORTS-1:0][15:0] throttle_rate,
    input logic [NUM_SUBCH-1:0][31:0] scrub_addr,
    input logic [NUM_SUBCH-1:0][31:0] scrub_passes,

    output logic [          9:0]                     actgov_sel,
    input  logic [         31:0]                     actgov_count,
    input  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][7:0] abo_max_rank,
    input  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][7:0] abo_max_bank,
    input  logic [NUM_SUBCH-1:0][         15:0]      abo_count,
    output logic                                     abo_max_clear,

    input logic [NUM_SUBCH-1:0] abo_event,
    input logic [NUM_SUBCH-1:0] alert_stuck_event
);

  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint[NUM_SUBCH] ();
  vt_mrr_if mrr ();
  vt_cfg_t cfg;
  vt_subch_status_t [NUM_SUBCH-1:0] subch_status;
  vt_line_addr_t [NUM_SUBCH-1:0] ce_addr;
  vt_line_addr_t [NUM_SUBCH-1:0] ue_addr;

  assign mrr.valid = mrr_valid;
  assign mrr.tag   = '0;
  assign mrr.data  = mrr_data;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch
    always_comb begin
      maint[k].row_issued       = '0;
      maint[k].row_issued.valid = row_valid[k];
      maint[k].row_issued.cmd   = vt_row_cmd_e'(row_cmd[k]);
      maint[k].row_issued.rank  = row_rank[k];
      maint[k].col_issued       = '0;
      maint[k].col_issued.valid = col_valid[k];
      maint[k].col_issued.cmd   = vt_col_cmd_e'(col_cmd[k]);
      maint[k].col_issued.rank  = col_rank[k];
    end
    assign maint[k].rank_closed = rank_closed[k];
    assign maint[k].rank_demand = '0;
    assign maint[k].rank_busy   = '0;
    assign tbl_valid[k]         = maint[k].tbl_req.valid;
    assign tbl_slot[k]          = maint[k].tbl_req.slot == MAINT_COL;
    assign tbl_row_cmd[k]       = maint[k].tbl_req.row_cmd;
    assign tbl_col_cmd[k]       = maint[k].tbl_req.col_cmd;
    assign tbl_rank[k]          = maint[k].tbl_req.rank;
    assign tbl_ma[k]            = maint[k].tbl_req.mr_addr;
    assign tbl_op[k]            = maint[k].tbl_req.mr_data;
    assign tbl_block_act[k]     = maint[k].tbl_block_act;
    assign tbl_close[k]         = maint[k].tbl_close;

    always_comb begin
      subch_status[k]             = '0;
      subch_status[k].pd_state    = MAX_RANKS'(pd_state[k]);
      subch_status[k].sr_state    = MAX_RANKS'(sr_state[k]);
      subch_status[k].abo_active  = abo_active[k];
      subch_status[k].alert_stuck = alert_stuck[k];
    end
    assign ce_addr[k] = ecc_ce_addr[k];
    assign ue_addr[k] = ecc_ue_addr[k];
  end

  assign cfg_timing      = cfg.timing;
  assign cfg_traffic_en  = cfg.traffic_en;
  assign cfg_capacity_mb = cfg.capacity_mb;

  vt_init #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_init (
      .clk,
      .rst_n,
      .pclk,
      .presetn,
      .paddr,
      .psel,
      .penable,
      .pwrite,
      .pwdata,
      .pstrb,
      .pprot,
      .pready,
      .prdata,
      .pslverr,
      .irq,
      .dram_reset_n,
      .phy_ready,
      .cfg,
      .init_done,
      .maint,
      .mrr,
      .subch_status,
      .ecc_ce_count,
      .ecc_ue_count,
      .ecc_ce_valid,
      .ecc_ce_addr(ce_addr),
      .ecc_ce_syndrome,
      .ecc_ue_valid,
      .ecc_ue_addr(ue_addr),
      .ecc_ue_syndrome,
      .ecc_ce_irq,
      .ecc_ue_irq,
      .ecc_clear,
      .qos_act_count,
      .qos_abo_cost,
      .throttle_rate,
      .scrub_addr,
      .scrub_passes,
      .actgov_sel,
      .actgov_count,
      .abo_max_rank,
      .abo_max_bank,
      .abo_count,
      .abo_max_clear,
      .abo_event,
      .alert_stuck_event,
      .safe_status('0),
      .safe_err_clear(),
      .zq_hold(1'b0)
  );

endmodule
