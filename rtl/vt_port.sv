// AXI4 slave front end of one port. Reads and writes are split into 64-byte line requests,
// decoded to subchannel, rank, bank and row, and queued per subchannel towards admission. Read
// lines take their reorder slot in AR order. The write tracker returns B in AW order once every
// line of the burst has committed.
module vt_port
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH  = 2,
    parameter int unsigned NUM_RANKS  = 2,
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    // The port reads only a few fields of the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input vt_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // AXI write address
    input  logic [   AXI_ID_W-1:0] s_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                   s_axi_awlock,
    input  logic [            3:0] s_axi_awcache,
    input  logic [            2:0] s_axi_awprot,
    input  logic [            3:0] s_axi_awqos,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,

    // AXI write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // AXI write response
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    // AXI read address
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arlock,
    input  logic [            3:0] s_axi_arcache,
    input  logic [            2:0] s_axi_arprot,
    input  logic [            3:0] s_axi_arqos,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,

    // Last R beat of a burst accepted on this port (RVALID, RREADY and RLAST)
    input logic rd_burst_done,

    vt_linereq_if.port    req,
    vt_rob_if.port        rob,
    vt_wcommit_if.tracker wcommit[NUM_SUBCH]
);

  // Lock, cache, protection, QoS and WLAST carry nothing for this slave: an exclusive access is
  // served as a normal one, and the beat count comes from AWLEN.
  logic unused_inputs;
  assign unused_inputs = ^{
          s_axi_awlock,
          s_axi_awcache,
          s_axi_awprot,
          s_axi_awqos,
          s_axi_wlast,
          s_axi_arlock,
          s_axi_arcache,
          s_axi_arprot,
          s_axi_arqos
      };

  logic lat_class;

  assign lat_class = cfg.lat_en && (cfg.lat_port == PORT_W'(PORT_INDEX));

  // Line FIFO and outstanding counts, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SUBCH-1:0] rd_line_push;
  logic [NUM_SUBCH-1:0] rd_line_full;
  logic [$clog2(AXI_MAX_READS + 1)-1:0] reads_outstanding;
  logic [NUM_SUBCH-1:0] wr_line_push;
  logic [NUM_SUBCH-1:0] wr_line_full;
  logic [WTAG_W:0] writes_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read side
  vt_port_rd #(
      .NUM_SUBCH (NUM_SUBCH),
      .NUM_RANKS (NUM_RANKS),
      .PORT_INDEX(PORT_INDEX)
  ) u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .traffic_en       (cfg.traffic_en),
      .hash_en          (cfg.hash_en),
      .lat_class        (lat_class),
      .capacity_mb      (cfg.capacity_mb),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .rd_burst_done    (rd_burst_done),
      .alloc_valid      (rob.alloc_valid),
      .alloc_ready      (rob.alloc_ready),
      .alloc_slot       (rob.alloc_slot),
      .alloc_id         (rob.alloc_id),
      .alloc_decerr     (rob.alloc_decerr),
      .alloc_offset     (rob.alloc_offset),
      .alloc_size       (rob.alloc_size),
      .alloc_beats      (rob.alloc_beats),
      .alloc_last       (rob.alloc_last),
      .rd_valid         (req.rd_valid),
      .rd_ready         (req.rd_ready),
      .rd_req           (req.rd_req),
      .line_push        (rd_line_push),
      .line_full        (rd_line_full),
      .reads_outstanding(reads_outstanding)
  );

  // Write side
  logic tracker_free;
  logic [WTAG_W-1:0] aw_tag;
  logic aw_fire;
  logic line_done;
  logic [WTAG_W-1:0] line_tag;
  logic line_counted;
  logic line_decerr;
  logic line_last;
  vt_port_wr #(
      .NUM_SUBCH (NUM_SUBCH),
      .NUM_RANKS (NUM_RANKS),
      .PORT_INDEX(PORT_INDEX)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .traffic_en   (cfg.traffic_en),
      .hash_en      (cfg.hash_en),
      .lat_class    (lat_class),
      .capacity_mb  (cfg.capacity_mb),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .tracker_free (tracker_free),
      .aw_tag       (aw_tag),
      .aw_fire      (aw_fire),
      .line_done    (line_done),
      .line_tag     (line_tag),
      .line_counted (line_counted),
      .line_decerr  (line_decerr),
      .line_last    (line_last),
      .wr_valid     (req.wr_valid),
      .wr_ready     (req.wr_ready),
      .wr_req       (req.wr_req),
      .wr_data      (req.wr_data),
      .wr_strb      (req.wr_strb),
      .line_push    (wr_line_push),
      .line_full    (wr_line_full)
  );

  // Commit events
  logic [NUM_SUBCH-1:0] full_commit;
  logic [NUM_SUBCH-1:0][TAG_W-1:0] full_tag;
  logic [NUM_SUBCH-1:0] merge_valid;
  logic [NUM_SUBCH-1:0][PORT_W-1:0] merge_port;
  logic [NUM_SUBCH-1:0][TAG_W-1:0] merge_tag;
  logic [NUM_SUBCH-1:0] merge_err;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_commit
    assign full_commit[s] = req.wr_valid[s] && req.wr_ready[s] && !req.wr_req[s].partial;
    assign full_tag[s]    = req.wr_req[s].tag;
    assign merge_valid[s] = wcommit[s].valid;
    assign merge_port[s]  = wcommit[s].port;
    assign merge_tag[s]   = wcommit[s].tag;
    assign merge_err[s]   = wcommit[s].err;
  end

  vt_port_wtrack #(
      .NUM_SUBCH (NUM_SUBCH),
      .PORT_INDEX(PORT_INDEX)
  ) u_wtrack (
      .clk               (clk),
      .rst_n             (rst_n),
      .aw_fire           (aw_fire),
      .aw_id             (s_axi_awid),
      .aw_tag            (aw_tag),
      .tracker_free      (tracker_free),
      .line_done         (line_done),
      .line_tag          (line_tag),
      .line_counted      (line_counted),
      .line_decerr       (line_decerr),
      .line_last         (line_last),
      .full_commit       (full_commit),
      .full_tag          (full_tag),
      .merge_valid       (merge_valid),
      .merge_port        (merge_port),
      .merge_tag         (merge_tag),
      .merge_err         (merge_err),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .writes_outstanding(writes_outstanding)
  );

endmodule
