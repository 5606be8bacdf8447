// Flat-port testbench top for vt_rdret
module vt_rdret_tb
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned ROB_DEPTH = 64
) (
    input logic    clk,
    input logic    rst_n,
    input vt_cfg_t cfg,

    input  logic [NUM_PORTS-1:0]                    alloc_valid,
    output logic [NUM_PORTS-1:0]                    alloc_ready,
    output logic [NUM_PORTS-1:0][    ROB_IDX_W-1:0] alloc_slot,
    input  logic [NUM_PORTS-1:0][     AXI_ID_W-1:0] alloc_id,
    input  logic [NUM_PORTS-1:0]                    alloc_decerr,
    input  logic [NUM_PORTS-1:0][LINE_OFFSET_W-1:0] alloc_offset,
    input  logic [NUM_PORTS-1:0][   AXI_SIZE_W-1:0] alloc_size,
    input  logic [NUM_PORTS-1:0][  LINE_OFFSET_W:0] alloc_beats,
    input  logic [NUM_PORTS-1:0]                    alloc_last,

    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] rdata,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] rresp,
    output logic [NUM_PORTS-1:0]                 rlast,
    output logic [NUM_PORTS-1:0]                 rvalid,
    input  logic [NUM_PORTS-1:0]                 rready,

    input  logic [NUM_SUBCH-1:0]                  tag_push,
    input  logic [NUM_SUBCH-1:0][            1:0] tag_kind,
    input  logic [NUM_SUBCH-1:0][     PORT_W-1:0] tag_port,
    input  logic [NUM_SUBCH-1:0][      TAG_W-1:0] tag_tag,
    input  logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] tag_addr,
    output logic [NUM_SUBCH-1:0]                  credit_return,

    input logic [NUM_SUBCH-1:0]                 line_valid,
    input logic [NUM_SUBCH-1:0][    LINE_W-1:0] line_data,
    input logic [NUM_SUBCH-1:0][           1:0] line_status,
    input logic [NUM_SUBCH-1:0][SYNDROME_W-1:0] line_syndrome,

    output logic [NUM_SUBCH-1:0]               merge_valid,
    output logic [NUM_SUBCH-1:0][WQ_IDX_W-1:0] merge_wq_idx,
    output logic [NUM_SUBCH-1:0][  LINE_W-1:0] merge_data,
    output logic [NUM_SUBCH-1:0][         1:0] merge_status,

    output logic [NUM_SUBCH-1:0]                  eccev_valid,
    output logic [NUM_SUBCH-1:0][            1:0] eccev_status,
    output logic [NUM_SUBCH-1:0][ SYNDROME_W-1:0] eccev_syndrome,
    output logic [NUM_SUBCH-1:0][    SUBCH_W-1:0] eccev_subch,
    output logic [NUM_SUBCH-1:0][LINE_ADDR_W-1:0] eccev_addr,
    output logic [NUM_SUBCH-1:0][            1:0] eccev_kind,

    output logic                 mrr_valid,
    output logic [    TAG_W-1:0] mrr_tag,
    output logic [MR_DATA_W-1:0] mrr_data,

    output logic           [NUM_SUBCH-1:0]             scrub_valid,
    output vt_ecc_status_e [NUM_SUBCH-1:0]             scrub_status,
    output logic           [NUM_SUBCH-1:0][LINE_W-1:0] scrub_data
);

  vt_rob_if rob[NUM_PORTS] ();
  vt_rdtag_if rdtag[NUM_SUBCH] ();
  vt_rdline_if rdline[NUM_SUBCH] ();
  vt_merge_if merge[NUM_SUBCH] ();
  vt_eccev_if eccev[NUM_SUBCH] ();
  vt_mrr_if mrr ();

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_port
    assign rob[n].alloc_valid = alloc_valid[n];
    assign alloc_ready[n] = rob[n].alloc_ready;
    assign alloc_slot[n] = rob[n].alloc_slot;
    assign rob[n].alloc_id = alloc_id[n];
    assign rob[n].alloc_decerr = alloc_decerr[n];
    assign rob[n].alloc_offset = alloc_offset[n];
    assign rob[n].alloc_size = alloc_size[n];
    assign rob[n].alloc_beats = alloc_beats[n];
    assign rob[n].alloc_last = alloc_last[n];
  end

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch
    assign rdtag[k].push = tag_push[k];
    assign rdtag[k].tag = '{
            kind: vt_rdtag_kind_e'(tag_kind[k]),
            port: tag_port[k],
            tag: tag_tag[k],
            addr: tag_addr[k]
        };
    assign credit_return[k] = rdtag[k].credit_return;
    assign rdline[k].valid = line_valid[k];
    assign rdline[k].data = line_data[k];
    assign rdline[k].status = vt_ecc_status_e'(line_status[k]);
    assign rdline[k].syndrome = line_syndrome[k];
    assign rdline[k].mrr_data = line_data[k][MR_DATA_W-1:0];
    assign merge_valid[k] = merge[k].valid;
    assign merge_wq_idx[k] = merge[k].wq_idx;
    assign merge_data[k] = merge[k].data;
    assign merge_status[k] = merge[k].status;
    assign eccev_valid[k] = eccev[k].valid;
    assign eccev_status[k] = eccev[k].status;
    assign eccev_syndrome[k] = eccev[k].syndrome;
    assign eccev_subch[k] = eccev[k].subch;
    assign eccev_addr[k] = eccev[k].addr;
    assign eccev_kind[k] = eccev[k].kind;
  end

  assign mrr_valid = mrr.valid;
  assign mrr_tag   = mrr.tag;
  assign mrr_data  = mrr.data;

  vt_rdret #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SUBCH(NUM_SUBCH),
      .ROB_DEPTH(ROB_DEPTH)
  ) u_rdret (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .rob         (rob),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .rvalid      (rvalid),
      .rready      (rready),
      .rdtag       (rdtag),
      .rdline      (rdline),
      .merge       (merge),
      .eccev       (eccev),
      .mrr         (mrr),
      .scrub_valid (scrub_valid),
      .scrub_status(scrub_status),
      .scrub_data  (scrub_data)
  );

endmodule
