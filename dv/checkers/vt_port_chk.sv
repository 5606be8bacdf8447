// Handshake, limit and FIFO checks on every vt_port
module vt_port_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic traffic_en,

    input logic [   AXI_ID_W-1:0] awid,
    input logic [ AXI_ADDR_W-1:0] awaddr,
    input logic [  AXI_LEN_W-1:0] awlen,
    input logic [ AXI_SIZE_W-1:0] awsize,
    input logic [AXI_BURST_W-1:0] awburst,
    input logic                   awvalid,
    input logic                   awready,
    input logic [ AXI_DATA_W-1:0] wdata,
    input logic [ AXI_STRB_W-1:0] wstrb,
    input logic                   wlast,
    input logic                   wvalid,
    input logic                   wready,
    input logic [   AXI_ID_W-1:0] bid,
    input logic [ AXI_RESP_W-1:0] bresp,
    input logic                   bvalid,
    input logic                   bready,
    input logic [   AXI_ID_W-1:0] arid,
    input logic [ AXI_ADDR_W-1:0] araddr,
    input logic [  AXI_LEN_W-1:0] arlen,
    input logic [ AXI_SIZE_W-1:0] arsize,
    input logic [AXI_BURST_W-1:0] arburst,
    input logic                   arvalid,
    input logic                   arready,

    input logic [$clog2(AXI_MAX_READS + 1)-1:0] reads_outstanding,
    input logic [                     WTAG_W:0] writes_outstanding,
    input logic [                NUM_SUBCH-1:0] rd_line_push,
    input logic [                NUM_SUBCH-1:0] rd_line_full,
    input logic [                NUM_SUBCH-1:0] wr_line_push,
    input logic [                NUM_SUBCH-1:0] wr_line_full
);

  localparam int unsigned COUNT_W = 32;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Master side holds its payload
  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  // Slave side holds B
  a_b_stable :
  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}));
  a_no_exokay :
  assert property (bvalid |-> bresp != RESP_EXOKAY);

  // Traffic gate
  a_ready_gated :
  assert property (!traffic_en |-> !awready && !wready && !arready);

  // Outstanding limits
  a_read_limit :
  assert property (reads_outstanding <= ($clog2(AXI_MAX_READS + 1))'(AXI_MAX_READS));
  a_read_full :
  assert property (arready |-> reads_outstanding < ($clog2(AXI_MAX_READS + 1))'(AXI_MAX_READS));
  a_write_limit :
  assert property (writes_outstanding <= (WTAG_W + 1)'(AXI_MAX_WRITES));
  a_write_full :
  assert property (awready |-> writes_outstanding < (WTAG_W + 1)'(AXI_MAX_WRITES));

  // B never ahead of AW
  logic [COUNT_W-1:0] aw_count;
  logic [COUNT_W-1:0] b_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      b_count  <= '0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1'b1;
      if (bvalid && bready) b_count <= b_count + 1'b1;
    end
  end

  a_b_after_aw :
  assert property (b_count <= aw_count);
  a_b_has_aw :
  assert property (bvalid |-> b_count < aw_count);

  // Writes between AW and B handshakes, the B register included
  a_write_handshake_limit :
  assert property (aw_count - b_count <= COUNT_W'(AXI_MAX_WRITES));

  // Line FIFOs
  a_rd_line_overflow :
  assert property ((rd_line_push & rd_line_full) == '0);
  a_wr_line_overflow :
  assert property ((wr_line_push & wr_line_full) == '0);

endmodule

bind vt_port vt_port_chk #(
    .NUM_SUBCH(NUM_SUBCH)
) u_vt_port_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .traffic_en        (cfg.traffic_en),
    .awid              (s_axi_awid),
    .awaddr            (s_axi_awaddr),
    .awlen             (s_axi_awlen),
    .awsize            (s_axi_awsize),
    .awburst           (s_axi_awburst),
    .awvalid           (s_axi_awvalid),
    .awready           (s_axi_awready),
    .wdata             (s_axi_wdata),
    .wstrb             (s_axi_wstrb),
    .wlast             (s_axi_wlast),
    .wvalid            (s_axi_wvalid),
    .wready            (s_axi_wready),
    .bid               (s_axi_bid),
    .bresp             (s_axi_bresp),
    .bvalid            (s_axi_bvalid),
    .bready            (s_axi_bready),
    .arid              (s_axi_arid),
    .araddr            (s_axi_araddr),
    .arlen             (s_axi_arlen),
    .arsize            (s_axi_arsize),
    .arburst           (s_axi_arburst),
    .arvalid           (s_axi_arvalid),
    .arready           (s_axi_arready),
    .reads_outstanding (reads_outstanding),
    .writes_outstanding(writes_outstanding),
    .rd_line_push      (rd_line_push),
    .rd_line_full      (rd_line_full),
    .wr_line_push      (wr_line_push),
    .wr_line_full      (wr_line_full)
);
