// ECC unit and error log testbench with flat ports
module tb_ecc
  import vt_pkg::*;
  import vt_ecc_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                  enc_in_valid,
    input  logic [    LINE_W-1:0] enc_in_data,
    output logic                  enc_out_valid,
    output logic [    LINE_W-1:0] enc_out_data,
    output logic [ECC_LANE_W-1:0] enc_out_ecc,

    input  logic                  dec_in_valid,
    input  logic [    LINE_W-1:0] dec_in_data,
    input  logic [ECC_LANE_W-1:0] dec_in_ecc,
    output logic                  dec_out_valid,
    output logic [    LINE_W-1:0] dec_out_data,
    output logic [           1:0] dec_out_status,
    output logic [SYNDROME_W-1:0] dec_out_syndrome,

    input  logic [NUM_SUBCH-1:0]                  ev_valid,
    input  logic [NUM_SUBCH-1:0][            1:0] ev_status,
    input  logic [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ev_syndrome,
    input  logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] ev_addr,
    input  logic [NUM_SUBCH-1:0][            1:0] ev_kind,
    input  logic [NUM_SUBCH-1:0]                  log_clear,
    output logic [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ce_count,
    output logic [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ue_count,
    output logic [NUM_SUBCH-1:0]                  ce_valid,
    output logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] ce_addr,
    output logic [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ce_syndrome,
    output logic [NUM_SUBCH-1:0]                  ue_valid,
    output logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] ue_addr,
    output logic [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ue_syndrome,
    output logic [NUM_SUBCH-1:0]                  ce_irq,
    output logic [NUM_SUBCH-1:0]                  ue_irq
);

  // The unit with its scrubber idle; the scrubber has a bench of its own
  vt_cfg_t cfg;
  vt_rdline_if line ();
  logic scrub_valid;
  vt_req_t scrub_req;
  logic [31:0] scrub_addr;
  logic [31:0] scrub_passes;

  assign cfg = '0;

  vt_ecc #(
      .NUM_SUBCH(NUM_SUBCH)
  ) u_ecc (
      .clk,
      .rst_n,
      .cfg,
      .enable     (1'b0),
      .wdb_valid  (enc_in_valid),
      .wdb_data   (enc_in_data),
      .wr_valid   (enc_out_valid),
      .wr_data    (enc_out_data),
      .wr_ecc     (enc_out_ecc),
      .rd_valid   (dec_in_valid),
      .rd_data    (dec_in_data),
      .rd_ecc     (dec_in_ecc),
      .rdline     (line),
      .scrub_valid,
      .scrub_req,
      .scrub_ready(1'b0),
      .scrub_done (1'b0),
      .scrub_addr,
      .scrub_passes
  );

  assign dec_out_valid    = line.valid;
  assign dec_out_data     = line.data;
  assign dec_out_status   = line.status;
  assign dec_out_syndrome = line.syndrome;

  vt_eccev_if ev[NUM_SUBCH] ();
  vt_line_addr_t [NUM_SUBCH-1:0] ce_addr_s;
  vt_line_addr_t [NUM_SUBCH-1:0] ue_addr_s;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_ev
    assign ev[k].valid    = ev_valid[k];
    assign ev[k].status   = vt_ecc_status_e'(ev_status[k]);
    assign ev[k].syndrome = ev_syndrome[k];
    assign ev[k].subch    = SUBCH_W'(k);
    assign ev[k].addr     = ev_addr[k];
    assign ev[k].kind     = vt_rdtag_kind_e'(ev_kind[k]);
    assign ce_addr[k]     = ce_addr_s[k];
    assign ue_addr[k]     = ue_addr_s[k];
  end

  vt_ecc_log #(
      .NUM_SUBCH(NUM_SUBCH)
  ) u_log (
      .clk,
      .rst_n,
      .ev,
      .clear  (log_clear),
      .ce_count,
      .ue_count,
      .ce_valid,
      .ce_addr(ce_addr_s),
      .ce_syndrome,
      .ue_valid,
      .ue_addr(ue_addr_s),
      .ue_syndrome,
      .ce_irq,
      .ue_irq
  );

endmodule
