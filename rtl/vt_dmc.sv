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

  // Outputs held idle until the units are wired in
  assign pready = 1'b1;
  assign prdata = '0;
  assign pslverr = 1'b0;
  assign irq = 1'b0;
  assign s_axi_awready = '0;
  assign s_axi_wready = '0;
  assign s_axi_bid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_bvalid = '0;
  assign s_axi_arready = '0;
  assign s_axi_rid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign s_axi_rlast = '0;
  assign s_axi_rvalid = '0;
  assign dram_reset_n = 1'b0;
  assign phy_row_valid = '0;
  assign phy_row_cmd = '0;
  assign phy_row_rank = '0;
  assign phy_row_bg = '0;
  assign phy_row_bank = '0;
  assign phy_row_addr = '0;
  assign phy_row_phase = '0;
  assign phy_col_valid = '0;
  assign phy_col_cmd = '0;
  assign phy_col_rank = '0;
  assign phy_col_bg = '0;
  assign phy_col_bank = '0;
  assign phy_col_addr = '0;
  assign phy_col_phase = '0;
  assign phy_wr_valid = '0;
  assign phy_wr_data = '0;
  assign phy_wr_ecc = '0;

endmodule
