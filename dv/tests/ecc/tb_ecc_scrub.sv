// Patrol scrubber testbench with the configuration fields as flat ports
module tb_ecc_scrub
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH   = 2,
    parameter int unsigned NUM_RANKS   = 2,
    parameter int unsigned SUBCH_INDEX = 1,
    parameter int unsigned WQ_DEPTH    = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                   enable,
    input logic                   scrub_en,
    input logic                   timing_safe,
    input logic                   hash_en,
    input logic [ LONG_CYC_W-1:0] scrub_interval,
    input logic [AXI_ADDR_W-1:20] capacity_mb,

    output logic                   req_valid,
    output logic [LINE_ADDR_W-1:0] req_addr,
    output logic                   req_write,
    output logic                   req_scrub,
    output logic                   req_partial,
    output logic                   req_lat_class,
    input  logic                   req_ready,
    input  logic                   done,
    output logic [           31:0] line_addr,
    output logic [           31:0] passes
);

  vt_cfg_t cfg;
  vt_req_t req;

  always_comb begin
    cfg                    = '0;
    cfg.scrub_en           = scrub_en;
    cfg.timing_safe        = timing_safe;
    cfg.hash_en            = hash_en;
    cfg.scrub_interval_cyc = scrub_interval;
    cfg.capacity_mb        = capacity_mb;
  end

  vt_ecc_scrub #(
      .NUM_SUBCH  (NUM_SUBCH),
      .NUM_RANKS  (NUM_RANKS),
      .SUBCH_INDEX(SUBCH_INDEX),
      .WQ_DEPTH   (WQ_DEPTH)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .enable   (enable),
      .req_valid(req_valid),
      .req      (req),
      .req_ready(req_ready),
      .done     (done),
      .line_addr(line_addr),
      .passes   (passes)
  );

  assign req_addr      = req.addr;
  assign req_write     = req.write;
  assign req_scrub     = req.scrub;
  assign req_partial   = req.partial;
  assign req_lat_class = req.lat_class;

endmodule
