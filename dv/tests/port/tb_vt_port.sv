// Flat test wrapper around vt_port, with its interfaces and the configuration fields it reads
module tb_vt_port
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH  = 2,
    parameter int unsigned NUM_RANKS  = 2,
    parameter int unsigned PORT_INDEX = 3
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                   traffic_en,
    input logic                   hash_en,
    input logic                   lat_en,
    input logic [     PORT_W-1:0] lat_port,
    input logic [AXI_ADDR_W-1:20] capacity_mb,

    // AXI
    input  logic [   AXI_ID_W-1:0] s_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                   s_axi_awlock,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wlast,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    output logic [   AXI_ID_W-1:0] s_axi_bid,
    output logic [ AXI_RESP_W-1:0] s_axi_bresp,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arlock,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic                   rd_burst_done,

    // Line requests
    output logic    [NUM_SUBCH-1:0]                 rd_valid,
    input  logic    [NUM_SUBCH-1:0]                 rd_ready,
    output vt_req_t [NUM_SUBCH-1:0]                 rd_req,
    output logic    [NUM_SUBCH-1:0]                 wr_valid,
    input  logic    [NUM_SUBCH-1:0]                 wr_ready,
    output vt_req_t [NUM_SUBCH-1:0]                 wr_req,
    output logic    [NUM_SUBCH-1:0][    LINE_W-1:0] wr_data,
    output logic    [NUM_SUBCH-1:0][LINE_BYTES-1:0] wr_strb,

    // Reorder slots
    output logic                     alloc_valid,
    input  logic                     alloc_ready,
    input  logic [    ROB_IDX_W-1:0] alloc_slot,
    output logic [     AXI_ID_W-1:0] alloc_id,
    output logic                     alloc_decerr,
    output logic [LINE_OFFSET_W-1:0] alloc_offset,
    output logic [   AXI_SIZE_W-1:0] alloc_size,
    output logic [  LINE_OFFSET_W:0] alloc_beats,
    output logic                     alloc_last,

    // Partial-write commits
    input logic [NUM_SUBCH-1:0]             commit_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] commit_port,
    input logic [NUM_SUBCH-1:0][ TAG_W-1:0] commit_tag,
    input logic [NUM_SUBCH-1:0]             commit_err
);

  vt_cfg_t cfg;
  vt_linereq_if #(.NUM_SUBCH(NUM_SUBCH)) req ();
  vt_rob_if rob ();
  vt_wcommit_if wcommit[NUM_SUBCH] ();

  always_comb begin
    cfg             = '0;
    cfg.traffic_en  = traffic_en;
    cfg.hash_en     = hash_en;
    cfg.lat_en      = lat_en;
    cfg.lat_port    = lat_port;
    cfg.capacity_mb = capacity_mb;
  end

  assign rd_valid        = req.rd_valid;
  assign rd_req          = req.rd_req;
  assign req.rd_ready    = rd_ready;
  assign wr_valid        = req.wr_valid;
  assign wr_req          = req.wr_req;
  assign wr_data         = req.wr_data;
  assign wr_strb         = req.wr_strb;
  assign req.wr_ready    = wr_ready;

  assign alloc_valid     = rob.alloc_valid;
  assign alloc_id        = rob.alloc_id;
  assign alloc_decerr    = rob.alloc_decerr;
  assign alloc_offset    = rob.alloc_offset;
  assign alloc_size      = rob.alloc_size;
  assign alloc_beats     = rob.alloc_beats;
  assign alloc_last      = rob.alloc_last;
  assign rob.alloc_ready = alloc_ready;
  assign rob.alloc_slot  = alloc_slot;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_commit
    assign wcommit[s].valid = commit_valid[s];
    assign wcommit[s].port  = commit_port[s];
    assign wcommit[s].tag   = commit_tag[s];
    assign wcommit[s].err   = commit_err[s];
  end

  vt_port #(
      .NUM_SUBCH (NUM_SUBCH),
      .NUM_RANKS (NUM_RANKS),
      .PORT_INDEX(PORT_INDEX)
  ) u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache('0),
      .s_axi_awprot ('0),
      .s_axi_awqos  ('0),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache('0),
      .s_axi_arprot ('0),
      .s_axi_arqos  ('0),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .rd_burst_done(rd_burst_done),
      .req          (req.port),
      .rob          (rob.port),
      .wcommit      (wcommit)
  );

endmodule
