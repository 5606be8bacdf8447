// ECC unit of one subchannel: the Hsiao encoder on the write data path, the two-stage
// decoder on the read return path and the patrol scrubber. The scrubber feeds admission
// like a port and learns from the read return when each of its reads has come back; the
// corrected write-back itself runs through the write queue's merge path.
module vt_ecc
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH   = 2,
    parameter int unsigned NUM_RANKS   = 2,
    parameter int unsigned SUBCH_INDEX = 0,
    parameter int unsigned WQ_DEPTH    = 32,
    parameter int unsigned STATUS_W    = 32
) (
    input logic    clk,
    input logic    rst_n,
    input vt_cfg_t cfg,
    input logic    enable,

    // Write data from the WDB to the PHY
    input  logic                  wdb_valid,
    input  logic [    LINE_W-1:0] wdb_data,
    output logic                  wr_valid,
    output logic [    LINE_W-1:0] wr_data,
    output logic [ECC_LANE_W-1:0] wr_ecc,

    // Read data from the PHY to the read return
    input logic                             rd_valid,
    input logic            [    LINE_W-1:0] rd_data,
    input logic            [ECC_LANE_W-1:0] rd_ecc,
          vt_rdline_if.ecc                  rdline,

    // Patrol scrub
    output logic                   scrub_valid,
    output vt_req_t                scrub_req,
    input  logic                   scrub_ready,
    input  logic                   scrub_done,
    output logic    [STATUS_W-1:0] scrub_addr,
    output logic    [STATUS_W-1:0] scrub_passes
);

  vt_ecc_enc u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wdb_valid),
      .in_data  (wdb_data),
      .out_valid(wr_valid),
      .out_data (wr_data),
      .out_ecc  (wr_ecc)
  );

  vt_ecc_dec u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(rd_valid),
      .rd_data (rd_data),
      .rd_ecc  (rd_ecc),
      .line    (rdline)
  );

  vt_ecc_scrub #(
      .NUM_SUBCH  (NUM_SUBCH),
      .NUM_RANKS  (NUM_RANKS),
      .SUBCH_INDEX(SUBCH_INDEX),
      .WQ_DEPTH   (WQ_DEPTH),
      .STATUS_W   (STATUS_W)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .enable   (enable),
      .req_valid(scrub_valid),
      .req      (scrub_req),
      .req_ready(scrub_ready),
      .done     (scrub_done),
      .line_addr(scrub_addr),
      .passes   (scrub_passes)
  );

endmodule
