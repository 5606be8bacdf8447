// Parameterized controller core: ports, admission, subchannels, read return and registers.
// Every per-port and per-subchannel bundle is a packed array here, and the build tops flatten them.
module vt_dmc
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32,
    parameter int unsigned ROB_DEPTH = 64
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    pclk,
    input  logic                                    presetn,

    // APB
    input  logic [15:0]                             paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [31:0]                             pwdata,
    input  logic [3:0]                              pstrb,
    input  logic [2:0]                              pprot,
    output logic                                    pready,
    output logic [31:0]                             prdata,
    output logic                                    pslverr,
    output logic                                    irq,

    // AXI write address
    input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]      s_axi_awid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0]    s_axi_awaddr,
    input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]     s_axi_awlen,
    input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]    s_axi_awsize,
    input  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0]   s_axi_awburst,
    input  logic [NUM_PORTS-1:0]                    s_axi_awlock,
    input  logic [NUM_PORTS-1:0][3:0]               s_axi_awcache,
    input  logic [NUM_PORTS-1:0][2:0]               s_axi_awprot,
    input  logic [NUM_PORTS-1:0][3:0]               s_axi_awqos,
    input  logic [NUM_PORTS-1:0]                    s_axi_awvalid,
    output logic [NUM_PORTS-1:0]                    s_axi_awready,

    // AXI write data
    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0]    s_axi_wdata,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0]    s_axi_wstrb,
    input  logic [NUM_PORTS-1:0]                    s_axi_wlast,
    input  logic [NUM_PORTS-1:0]                    s_axi_wvalid,
    output logic [NUM_PORTS-1:0]                    s_axi_wready,

    // AXI write response
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]      s_axi_bid,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0]    s_axi_bresp,
    output logic [NUM_PORTS-1:0]                    s_axi_bvalid,
    input  logic [NUM_PORTS-1:0]                    s_axi_bready,

    // AXI read address
    input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]      s_axi_arid,
    input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0]    s_axi_araddr,
    input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]     s_axi_arlen,
    input  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]    s_axi_arsize,
    input  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0]   s_axi_arburst,
    input  logic [NUM_PORTS-1:0]                    s_axi_arlock,
    input  logic [NUM_PORTS-1:0][3:0]               s_axi_arcache,
    input  logic [NUM_PORTS-1:0][2:0]               s_axi_arprot,
    input  logic [NUM_PORTS-1:0][3:0]               s_axi_arqos,
    input  logic [NUM_PORTS-1:0]                    s_axi_arvalid,
    output logic [NUM_PORTS-1:0]                    s_axi_arready,

    // AXI read data
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]      s_axi_rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0]    s_axi_rdata,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0]    s_axi_rresp,
    output logic [NUM_PORTS-1:0]                    s_axi_rlast,
    output logic [NUM_PORTS-1:0]                    s_axi_rvalid,
    input  logic [NUM_PORTS-1:0]                    s_axi_rready,

    // DRAM and PHY
    output logic                                    dram_reset_n,
    input  logic                                    phy_ready,
    output logic [NUM_SUBCH-1:0]                    phy_row_valid,
    output logic [NUM_SUBCH-1:0][3:0]               phy_row_cmd,
    output logic [NUM_SUBCH-1:0][RANK_W-1:0]        phy_row_rank,
    output logic [NUM_SUBCH-1:0][BG_W-1:0]          phy_row_bg,
    output logic [NUM_SUBCH-1:0][BA_W-1:0]          phy_row_bank,
    output logic [NUM_SUBCH-1:0][ROW_W-1:0]         phy_row_addr,
    output logic [NUM_SUBCH-1:0][PHASE_W-1:0]       phy_row_phase,
    output logic [NUM_SUBCH-1:0]                    phy_col_valid,
    output logic [NUM_SUBCH-1:0][1:0]               phy_col_cmd,
    output logic [NUM_SUBCH-1:0][RANK_W-1:0]        phy_col_rank,
    output logic [NUM_SUBCH-1:0][BG_W-1:0]          phy_col_bg,
    output logic [NUM_SUBCH-1:0][BA_W-1:0]          phy_col_bank,
    output logic [NUM_SUBCH-1:0][COL_ADDR_W-1:0]    phy_col_addr,
    output logic [NUM_SUBCH-1:0][PHASE_W-1:0]       phy_col_phase,
    output logic [NUM_SUBCH-1:0]                    phy_wr_valid,
    output logic [NUM_SUBCH-1:0][LINE_W-1:0]        phy_wr_data,
    output logic [NUM_SUBCH-1:0][ECC_LANE_W-1:0]    phy_wr_ecc,
    input  logic [NUM_SUBCH-1:0]                    phy_rd_valid,
    input  logic [NUM_SUBCH-1:0][LINE_W-1:0]        phy_rd_data,
    input  logic [NUM_SUBCH-1:0][ECC_LANE_W-1:0]    phy_rd_ecc,
    input  logic [NUM_SUBCH-1:0]                    phy_alert_n
);

  localparam int unsigned ABO_MAX_W = 8;
  localparam int unsigned ABO_COUNT_W = 16;
  localparam int unsigned REG_W = 32;

  // Reset synchronizers
  logic rst_sync_n;
  logic presetn_sync;

  vt_sync_reset u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  vt_sync_reset u_presetn_sync (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(presetn_sync)
  );

  // Unit connections
  vt_cfg_t cfg;
  logic init_done;

  vt_linereq_if #(.NUM_SUBCH(NUM_SUBCH)) linereq[NUM_PORTS] ();
  vt_rob_if rob[NUM_PORTS] ();
  vt_wcommit_if wcommit[NUM_SUBCH] ();
  vt_admit_if admit[NUM_SUBCH] ();
  vt_act_if #(.NUM_PORTS(NUM_PORTS)) act[NUM_SUBCH] ();
  vt_rdtag_if rdtag[NUM_SUBCH] ();
  vt_rdline_if rdline[NUM_SUBCH] ();
  vt_merge_if merge[NUM_SUBCH] ();
  vt_eccev_if eccev[NUM_SUBCH] ();
  vt_maint_if #(.NUM_RANKS(NUM_RANKS)) maint[NUM_SUBCH] ();
  vt_safe_if #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_RANKS(NUM_RANKS)
  ) safe[NUM_SUBCH] ();
  vt_mrr_if mrr ();

  // AXI ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    vt_port #(
        .NUM_SUBCH (NUM_SUBCH),
        .NUM_RANKS (NUM_RANKS),
        .PORT_INDEX(p)
    ) u_port (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .cfg          (cfg),
        .s_axi_awid   (s_axi_awid[p]),
        .s_axi_awaddr (s_axi_awaddr[p]),
        .s_axi_awlen  (s_axi_awlen[p]),
        .s_axi_awsize (s_axi_awsize[p]),
        .s_axi_awburst(s_axi_awburst[p]),
        .s_axi_awlock (s_axi_awlock[p]),
        .s_axi_awcache(s_axi_awcache[p]),
        .s_axi_awprot (s_axi_awprot[p]),
        .s_axi_awqos  (s_axi_awqos[p]),
        .s_axi_awvalid(s_axi_awvalid[p]),
        .s_axi_awready(s_axi_awready[p]),
        .s_axi_wdata  (s_axi_wdata[p]),
        .s_axi_wstrb  (s_axi_wstrb[p]),
        .s_axi_wlast  (s_axi_wlast[p]),
        .s_axi_wvalid (s_axi_wvalid[p]),
        .s_axi_wready (s_axi_wready[p]),
        .s_axi_bid    (s_axi_bid[p]),
        .s_axi_bresp  (s_axi_bresp[p]),
        .s_axi_bvalid (s_axi_bvalid[p]),
        .s_axi_bready (s_axi_bready[p]),
        .s_axi_arid   (s_axi_arid[p]),
        .s_axi_araddr (s_axi_araddr[p]),
        .s_axi_arlen  (s_axi_arlen[p]),
        .s_axi_arsize (s_axi_arsize[p]),
        .s_axi_arburst(s_axi_arburst[p]),
        .s_axi_arlock (s_axi_arlock[p]),
        .s_axi_arcache(s_axi_arcache[p]),
        .s_axi_arprot (s_axi_arprot[p]),
        .s_axi_arqos  (s_axi_arqos[p]),
        .s_axi_arvalid(s_axi_arvalid[p]),
        .s_axi_arready(s_axi_arready[p]),
        .rd_burst_done(s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rlast[p]),
        .req          (linereq[p]),
        .rob          (rob[p]),
        .wcommit      (wcommit)
    );
  end

  // Timing-safe mode sequencer
  localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  vt_safe_state_e safe_state;
  logic [PORT_IDX_W-1:0] safe_port;
  vt_safe_status_t safe_status;
  logic safe_err_clear;
  logic [NUM_SUBCH-1:0] queues_empty;
  logic zq_hold;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_queues_empty
    assign queues_empty[k] = 32'(admit[k].rq_free) == RQ_DEPTH && 32'(admit[k].wq_free) == WQ_DEPTH;
    assign safe[k].zq_busy = |maint[k].tbl_block_act;
  end

  // Admission
  logic [NUM_PORTS-1:0][REG_W-1:0] qos_act_count;

  // The patrol scrubber is not built yet, so its request and return ports stay open
  /* verilator lint_off PINCONNECTEMPTY */
  vt_qos #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_qos (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .cfg        (cfg),
      .req        (linereq),
      .admit      (admit),
      .act        (act),
      .scrub_valid('0),
      .scrub_req  ('0),
      .scrub_ready(),
      .safe_state (safe_state),
      .safe_port  (safe_port),
      .act_count  (qos_act_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Subchannels
  vt_subch_status_t [NUM_SUBCH-1:0] subch_status;
  logic [NUM_SUBCH-1:0] abo_event;
  logic [NUM_SUBCH-1:0] alert_stuck_event;
  vt_row_slot_t [NUM_SUBCH-1:0] row_cmd;
  vt_col_slot_t [NUM_SUBCH-1:0] col_cmd;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch
    vt_subch #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_RANKS  (NUM_RANKS),
        .RQ_DEPTH   (RQ_DEPTH),
        .WQ_DEPTH   (WQ_DEPTH)
    ) u_subch (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .cfg              (cfg),
        .enable           (init_done),
        .admit            (admit[k]),
        .act              (act[k]),
        .rdtag            (rdtag[k]),
        .rdline           (rdline[k]),
        .merge            (merge[k]),
        .wcommit          (wcommit[k]),
        .maint            (maint[k]),
        .safe             (safe[k]),
        .row_cmd          (row_cmd[k]),
        .col_cmd          (col_cmd[k]),
        .wr_valid         (phy_wr_valid[k]),
        .wr_data          (phy_wr_data[k]),
        .wr_ecc           (phy_wr_ecc[k]),
        .rd_valid         (phy_rd_valid[k]),
        .rd_data          (phy_rd_data[k]),
        .rd_ecc           (phy_rd_ecc[k]),
        .alert_n          (phy_alert_n[k]),
        .status           (subch_status[k]),
        .abo_event        (abo_event[k]),
        .alert_stuck_event(alert_stuck_event[k])
    );

    assign phy_row_valid[k] = row_cmd[k].valid;
    assign phy_row_cmd[k]   = row_cmd[k].cmd;
    assign phy_row_rank[k]  = row_cmd[k].rank;
    assign phy_row_bg[k]    = row_cmd[k].bg;
    assign phy_row_bank[k]  = row_cmd[k].bank;
    assign phy_row_addr[k]  = row_cmd[k].addr;
    assign phy_row_phase[k] = row_cmd[k].phase;
    assign phy_col_valid[k] = col_cmd[k].valid;
    assign phy_col_cmd[k]   = col_cmd[k].cmd;
    assign phy_col_rank[k]  = col_cmd[k].rank;
    assign phy_col_bg[k]    = col_cmd[k].bg;
    assign phy_col_bank[k]  = col_cmd[k].bank;
    assign phy_col_addr[k]  = col_cmd[k].addr;
    assign phy_col_phase[k] = col_cmd[k].phase;
  end

  // Timing-safe mode sequencer
  vt_safe_ctrl #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH)
  ) u_safe_ctrl (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .cfg         (cfg),
      .init_done   (init_done),
      .queues_empty(queues_empty),
      .subch_status(subch_status),
      .row_issued  (row_cmd),
      .err_clear   (safe_err_clear),
      .safe        (safe),
      .state       (safe_state),
      .admit_port  (safe_port),
      .status      (safe_status),
      .zq_hold     (zq_hold)
  );

  // Read return
  /* verilator lint_off PINCONNECTEMPTY */
  vt_rdret #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_rdret (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .cfg         (cfg),
      .rob         (rob),
      .rid         (s_axi_rid),
      .rdata       (s_axi_rdata),
      .rresp       (s_axi_rresp),
      .rlast       (s_axi_rlast),
      .rvalid      (s_axi_rvalid),
      .rready      (s_axi_rready),
      .rdtag       (rdtag),
      .rdline      (rdline),
      .merge       (merge),
      .eccev       (eccev),
      .mrr         (mrr),
      .scrub_valid (),
      .scrub_status(),
      .scrub_data  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ECC error log
  logic [NUM_SUBCH-1:0] ecc_clear;
  logic [NUM_SUBCH-1:0][REG_W-1:0] ecc_ce_count;
  logic [NUM_SUBCH-1:0][REG_W-1:0] ecc_ue_count;
  logic [NUM_SUBCH-1:0] ecc_ce_valid;
  vt_line_addr_t [NUM_SUBCH-1:0] ecc_ce_addr;
  logic [NUM_SUBCH-1:0][SYNDROME_W-1:0] ecc_ce_syndrome;
  logic [NUM_SUBCH-1:0] ecc_ue_valid;
  vt_line_addr_t [NUM_SUBCH-1:0] ecc_ue_addr;
  logic [NUM_SUBCH-1:0][SYNDROME_W-1:0] ecc_ue_syndrome;
  logic [NUM_SUBCH-1:0] ecc_ce_irq;
  logic [NUM_SUBCH-1:0] ecc_ue_irq;

  vt_ecc_log #(
      .NUM_SUBCH(NUM_SUBCH)
  ) u_ecc_log (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .ev         (eccev),
      .clear      (ecc_clear),
      .ce_count   (ecc_ce_count),
      .ue_count   (ecc_ue_count),
      .ce_valid   (ecc_ce_valid),
      .ce_addr    (ecc_ce_addr),
      .ce_syndrome(ecc_ce_syndrome),
      .ue_valid   (ecc_ue_valid),
      .ue_addr    (ecc_ue_addr),
      .ue_syndrome(ecc_ue_syndrome),
      .ce_irq     (ecc_ce_irq),
      .ue_irq     (ecc_ue_irq)
  );

  // ACT governor
  logic [9:0] actgov_sel;
  logic [REG_W-1:0] actgov_count;
  logic abo_max_clear;
  // A build with fewer subchannels or ranks reads only the low bytes of these words
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REG_W-1:0] abo_max_rank_word;
  logic [REG_W-1:0] abo_max_bank_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][ABO_MAX_W-1:0] abo_max_rank;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][ABO_MAX_W-1:0] abo_max_bank;
  logic [NUM_SUBCH-1:0][ABO_COUNT_W-1:0] abo_count;
  logic [NUM_PORTS-1:0][REG_W-1:0] qos_abo_cost;

  vt_actgov #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_actgov (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg),
      .act          (act),
      .safe         (safe),
      .alert_n      (phy_alert_n),
      .row_issued   (row_cmd),
      .abo_event    (abo_event),
      .abo_max_clear(abo_max_clear),
      .sel          (actgov_sel),
      .count        (actgov_count),
      .abo_max_rank (abo_max_rank_word),
      .abo_max_bank (abo_max_bank_word),
      .abo_cost     (qos_abo_cost),
      .abo_count    (abo_count)
  );

  // The register words hold one byte per subchannel and rank, lowest first
  assign abo_max_rank = abo_max_rank_word[$bits(abo_max_rank)-1:0];
  assign abo_max_bank = abo_max_bank_word[$bits(abo_max_bank)-1:0];

  // Registers, init and ZQ tables
  vt_init #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_init (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .pclk             (pclk),
      .presetn          (presetn_sync),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .dram_reset_n     (dram_reset_n),
      .phy_ready        (phy_ready),
      .cfg              (cfg),
      .init_done        (init_done),
      .maint            (maint),
      .mrr              (mrr),
      .subch_status     (subch_status),
      .ecc_ce_count     (ecc_ce_count),
      .ecc_ue_count     (ecc_ue_count),
      .ecc_ce_valid     (ecc_ce_valid),
      .ecc_ce_addr      (ecc_ce_addr),
      .ecc_ce_syndrome  (ecc_ce_syndrome),
      .ecc_ue_valid     (ecc_ue_valid),
      .ecc_ue_addr      (ecc_ue_addr),
      .ecc_ue_syndrome  (ecc_ue_syndrome),
      .ecc_ce_irq       (ecc_ce_irq),
      .ecc_ue_irq       (ecc_ue_irq),
      .ecc_clear        (ecc_clear),
      .qos_act_count    (qos_act_count),
      .qos_abo_cost     (qos_abo_cost),
      .actgov_sel       (actgov_sel),
      .actgov_count     (actgov_count),
      .abo_max_rank     (abo_max_rank),
      .abo_max_bank     (abo_max_bank),
      .abo_count        (abo_count),
      .abo_max_clear    (abo_max_clear),
      .abo_event        (abo_event),
      .alert_stuck_event(alert_stuck_event),
      .safe_status      (safe_status),
      .safe_err_clear   (safe_err_clear),
      .zq_hold          (zq_hold)
  );

endmodule
