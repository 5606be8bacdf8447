// Register block of the controller: APB bridge, register file, timing commit
// and the init and ZQ table sequencer. The table sequencer and the commit
// share each subchannel's table claim, so either one blocks ACTs and closes
// banks through the same maint.tbl_block_act and maint.tbl_close bits. While
// the commit runs, table requests are held back with those of the other owners.
module vt_init
  import vt_pkg::*;
  import vt_init_pkg::*;
  import vt_ecc_pkg::*;
#(
    parameter int unsigned NUM_PORTS      = 8,
    parameter int unsigned NUM_SUBCH      = 2,
    parameter int unsigned NUM_RANKS      = 2,
    parameter int unsigned RQ_DEPTH       = 64,
    parameter int unsigned WQ_DEPTH       = 32,
    parameter int unsigned ROB_DEPTH      = 64,
    parameter int unsigned ACTGOV_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // APB
    input  vt_reg_addr_t                  paddr,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  vt_reg_word_t                  pwdata,
    input  logic         [APB_STRB_W-1:0] pstrb,
    input  logic         [           2:0] pprot,
    output logic                          pready,
    output vt_reg_word_t                  prdata,
    output logic                          pslverr,
    output logic                          irq,

    // DRAM and PHY
    output logic dram_reset_n,
    input  logic phy_ready,

    output vt_cfg_t cfg,
    output logic    init_done,

    vt_maint_if.init maint[NUM_SUBCH],
    vt_mrr_if.init   mrr,

    // Unit status
    input vt_subch_status_t [NUM_SUBCH-1:0] subch_status,

    input  logic          [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ecc_ce_count,
    input  logic          [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ecc_ue_count,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ce_valid,
    input  vt_line_addr_t [NUM_SUBCH-1:0]                  ecc_ce_addr,
    input  logic          [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ecc_ce_syndrome,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ue_valid,
    input  vt_line_addr_t [NUM_SUBCH-1:0]                  ecc_ue_addr,
    input  logic          [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ecc_ue_syndrome,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ce_irq,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ue_irq,
    output logic          [NUM_SUBCH-1:0]                  ecc_clear,

    input logic [NUM_SUBCH-1:0][APB_DATA_W-1:0] scrub_addr,
    input logic [NUM_SUBCH-1:0][APB_DATA_W-1:0] scrub_passes,

    input logic [NUM_PORTS-1:0][APB_DATA_W-1:0] qos_act_count,
    input logic [NUM_PORTS-1:0][APB_DATA_W-1:0] qos_abo_cost,
    input logic [NUM_PORTS-1:0][THROTTLE_RATE_W-1:0] throttle_rate,

    output logic         [ACTGOV_SEL_W-1:0]                                 actgov_sel,
    input  vt_reg_word_t                                                    actgov_count,
    input  logic         [   NUM_SUBCH-1:0][  NUM_RANKS-1:0][ABO_MAX_W-1:0] abo_max_rank,
    input  logic         [   NUM_SUBCH-1:0][  NUM_RANKS-1:0][ABO_MAX_W-1:0] abo_max_bank,
    input  logic         [   NUM_SUBCH-1:0][ABO_COUNT_W-1:0]                abo_count,
    output logic                                                            abo_max_clear,

    input logic [NUM_SUBCH-1:0] abo_event,
    input logic [NUM_SUBCH-1:0] alert_stuck_event,

    // Timing-safe mode
    input  vt_safe_status_t safe_status,
    output logic            safe_err_clear,
    input  logic            zq_hold
);

  // APB bridge
  logic                          reg_req;
  logic                          reg_write;
  vt_reg_addr_t                  reg_addr;
  vt_reg_word_t                  reg_wdata;
  logic         [APB_STRB_W-1:0] reg_strb;
  logic                          reg_ack;
  vt_reg_word_t                  reg_rdata;
  logic                          reg_err;

  // PPROT carries nothing the register map uses
  // verilator lint_off UNUSEDSIGNAL
  logic                          unused_pprot;
  assign unused_pprot = ^pprot;
  // verilator lint_on UNUSEDSIGNAL

  vt_apb_bridge u_bridge (
      .pclk,
      .presetn,
      .paddr,
      .psel,
      .penable,
      .pwrite,
      .pwdata,
      .pstrb,
      .pready,
      .prdata,
      .pslverr,
      .clk,
      .rst_n,
      .reg_req,
      .reg_write,
      .reg_addr,
      .reg_wdata,
      .reg_strb,
      .reg_ack,
      .reg_rdata,
      .reg_err
  );

  // Scheduler side of every subchannel
  vt_row_slot_t  [NUM_SUBCH-1:0]                row_issued;
  vt_col_slot_t  [NUM_SUBCH-1:0]                col_issued;
  logic          [NUM_SUBCH-1:0][NUM_RANKS-1:0] rank_closed;
  vt_maint_req_t [NUM_SUBCH-1:0]                tbl_req;
  logic          [NUM_SUBCH-1:0][NUM_RANKS-1:0] table_claim;
  logic          [NUM_SUBCH-1:0][NUM_RANKS-1:0] resting;
  logic          [NUM_RANKS-1:0]                commit_claim;
  logic                                         commit_hold;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_maint
    assign row_issued[k]        = maint[k].row_issued;
    assign col_issued[k]        = maint[k].col_issued;
    assign rank_closed[k]       = maint[k].rank_closed;
    assign maint[k].commit_hold = commit_hold;

    always_comb begin
      maint[k].tbl_req = tbl_req[k];
      if (commit_hold) maint[k].tbl_req.valid = 1'b0;
    end

    assign maint[k].tbl_block_act = table_claim[k] | commit_claim;
    assign maint[k].tbl_close = table_claim[k] | commit_claim;
    assign resting[k]             = subch_status[k].pd_state[NUM_RANKS-1:0] |
        subch_status[k].sr_state[NUM_RANKS-1:0];

    // Rank demand and busy are for the refresh and power owners
    // verilator lint_off UNUSEDSIGNAL
    logic unused_maint;
    assign unused_maint = ^{maint[k].rank_demand, maint[k].rank_busy};
    // verilator lint_on UNUSEDSIGNAL
  end

  // MRR data returns in command order, one outstanding at a time
  // verilator lint_off UNUSEDSIGNAL
  logic unused_mrr_tag;
  assign unused_mrr_tag = ^mrr.tag;
  // verilator lint_on UNUSEDSIGNAL

  // Register file
  logic                             init_start;
  logic                             zq_en;
  vt_tbl_entry_t [INIT_ENTRIES-1:0] init_table;
  vt_tbl_entry_t [  ZQ_ENTRIES-1:0] zq_table;
  logic                             init_busy;
  logic                             init_done_event;
  vt_mrr_data_t                     mrr_data;
  logic                             commit_start;
  logic                             commit_busy;
  logic                             commit_apply;
  logic                             commit_done;
  vt_timing_t                       timing_next;

  vt_regfile #(
      .NUM_PORTS     (NUM_PORTS),
      .NUM_SUBCH     (NUM_SUBCH),
      .NUM_RANKS     (NUM_RANKS),
      .RQ_DEPTH      (RQ_DEPTH),
      .WQ_DEPTH      (WQ_DEPTH),
      .ROB_DEPTH     (ROB_DEPTH),
      .ACTGOV_LATENCY(ACTGOV_LATENCY)
  ) u_regfile (
      .clk,
      .rst_n,
      .reg_req,
      .reg_write,
      .reg_addr,
      .reg_wdata,
      .reg_strb,
      .reg_ack,
      .reg_rdata,
      .reg_err,
      .cfg,
      .irq,
      .init_start,
      .zq_en,
      .init_table,
      .zq_table,
      .init_busy,
      .init_done,
      .init_done_event,
      .dram_reset_n,
      .phy_ready,
      .mrr_data,
      .commit_start,
      .commit_busy,
      .commit_apply,
      .commit_done,
      .timing_next,
      .subch_status,
      .ecc_ce_count,
      .ecc_ue_count,
      .ecc_ce_valid,
      .ecc_ce_addr,
      .ecc_ce_syndrome,
      .ecc_ue_valid,
      .ecc_ue_addr,
      .ecc_ue_syndrome,
      .ecc_ce_irq,
      .ecc_ue_irq,
      .ecc_clear,
      .scrub_addr,
      .scrub_passes,
      .qos_act_count,
      .qos_abo_cost,
      .throttle_rate,
      .actgov_sel,
      .actgov_count,
      .abo_max_rank,
      .abo_max_bank,
      .abo_count,
      .abo_max_clear,
      .abo_event,
      .alert_stuck_event,
      .safe_status,
      .safe_err_clear
  );

  // Table sequencer
  vt_tblseq #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_tblseq (
      .clk,
      .rst_n,
      .init_start,
      .phy_ready,
      .zq_en,
      .zq_hold,
      .zq_interval(cfg.zq_interval_cyc),
      .init_table,
      .zq_table,
      .init_busy,
      .init_done,
      .init_done_event,
      .dram_reset_n,
      .mrr_data,
      .tbl_req,
      .claim      (table_claim),
      .resting,
      .row_issued,
      .col_issued,
      .rank_closed,
      .mrr_valid  (mrr.valid),
      .mrr_value  (mrr.data)
  );

  // Timing commit
  vt_init_commit #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_commit (
      .clk,
      .rst_n,
      .commit_start,
      .timing_live(cfg.timing),
      .timing_next,
      .row_issued,
      .rank_closed,
      .busy       (commit_busy),
      .hold       (commit_hold),
      .claim      (commit_claim),
      .apply      (commit_apply),
      .done       (commit_done)
  );

endmodule
