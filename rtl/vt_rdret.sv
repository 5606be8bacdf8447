// Read return: per-subchannel read queues (vt_rdret_rdq) feed per-port reorder buffers and R
// channels (vt_rdret_rob), read-modify-write merges, scrub lines and MRR data. A port's buffer
// takes one line per subchannel per cycle, so a queue head bound for a port always leaves. MRR
// heads share the single MRR output through a round-robin pointer, and the others wait in
// their queues.
module vt_rdret
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned ROB_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // No read-return setting is configurable; the input keeps the unit interface uniform.
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    vt_rob_if.rdret rob[NUM_PORTS],

    // AXI read data of every port
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] rdata,
    output logic [NUM_PORTS-1:0][AXI_RESP_W-1:0] rresp,
    output logic [NUM_PORTS-1:0]                 rlast,
    output logic [NUM_PORTS-1:0]                 rvalid,
    input  logic [NUM_PORTS-1:0]                 rready,

    vt_rdtag_if.rdret  rdtag [NUM_SUBCH],
    vt_rdline_if.rdret rdline[NUM_SUBCH],
    vt_merge_if.rdret  merge [NUM_SUBCH],
    vt_eccev_if.rdret  eccev [NUM_SUBCH],
    vt_mrr_if.rdret    mrr,

    // Scrub read lines
    output logic           [NUM_SUBCH-1:0]             scrub_valid,
    output vt_ecc_status_e [NUM_SUBCH-1:0]             scrub_status,
    output logic           [NUM_SUBCH-1:0][LINE_W-1:0] scrub_data
);

  localparam int unsigned SLOT_W = $clog2(ROB_DEPTH);
  localparam int unsigned SUBCH_IDX_W = NUM_SUBCH > 1 ? $clog2(NUM_SUBCH) : 1;

  // Read queues
  logic [NUM_SUBCH-1:0] head_valid;
  vt_rdtag_kind_e [NUM_SUBCH-1:0] head_kind;
  logic [NUM_SUBCH-1:0] head_exit;
  logic [NUM_SUBCH-1:0] out_valid;
  vt_rdtag_kind_e [NUM_SUBCH-1:0] out_kind;
  logic [NUM_SUBCH-1:0][PORT_W-1:0] out_port;
  logic [NUM_SUBCH-1:0][TAG_W-1:0] out_tag;
  logic [NUM_SUBCH-1:0][LINE_W-1:0] out_data;
  vt_ecc_status_e [NUM_SUBCH-1:0] out_status;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_rdq
    vt_rdret_rdq #(
        .SUBCH_INDEX(k)
    ) u_rdq (
        .clk         (clk),
        .rst_n       (rst_n),
        .rdtag       (rdtag[k]),
        .rdline      (rdline[k]),
        .eccev       (eccev[k]),
        .merge       (merge[k]),
        .head_valid  (head_valid[k]),
        .head_kind   (head_kind[k]),
        .head_exit   (head_exit[k]),
        .out_valid   (out_valid[k]),
        .out_kind    (out_kind[k]),
        .out_port    (out_port[k]),
        .out_tag     (out_tag[k]),
        .out_data    (out_data[k]),
        .out_status  (out_status[k]),
        .scrub_valid (scrub_valid[k]),
        .scrub_status(scrub_status[k]),
        .scrub_data  (scrub_data[k])
    );
  end

  // MRR heads share one output, round-robin from the last granted queue
  logic [  NUM_SUBCH-1:0] mrr_want;
  logic [  NUM_SUBCH-1:0] mrr_grant;
  logic [SUBCH_IDX_W-1:0] mrr_last;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_want
    assign mrr_want[k] = head_valid[k] && head_kind[k] == RDTAG_MRR;
  end

  always_comb begin
    mrr_grant = '0;
    for (int step = 1; step <= NUM_SUBCH; step++) begin
      int unsigned k;
      k = int'(mrr_last) + step;
      if (k >= NUM_SUBCH) k -= NUM_SUBCH;
      if (mrr_grant == '0 && mrr_want[k]) mrr_grant[k] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrr_last <= '0;
    end else begin
      for (int k = 0; k < NUM_SUBCH; k++) begin
        if (mrr_grant[k]) mrr_last <= SUBCH_IDX_W'(k);
      end
    end
  end

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_exit
    always_comb begin
      unique case (head_kind[k])
        RDTAG_MRR: head_exit[k] = mrr_grant[k];
        default:   head_exit[k] = head_valid[k];
      endcase
    end
  end

  // MRR data, from at most one queue per cycle
  always_comb begin
    mrr.valid = 1'b0;
    mrr.tag   = '0;
    mrr.data  = '0;
    for (int k = 0; k < NUM_SUBCH; k++) begin
      if (out_valid[k] && out_kind[k] == RDTAG_MRR) begin
        mrr.valid = 1'b1;
        mrr.tag   = out_tag[k];
        mrr.data  = out_data[k][MR_DATA_W-1:0];
      end
    end
  end

  // Reorder buffers and R channels
  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_rob
    logic [NUM_SUBCH-1:0] line_valid;
    logic [NUM_SUBCH-1:0][SLOT_W-1:0] line_slot;
    logic [NUM_SUBCH-1:0] line_uncorr;

    for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_line
      assign line_valid[k] = out_valid[k] && out_kind[k] == RDTAG_PORT && out_port[k] == PORT_W'(n);
      assign line_slot[k] = out_tag[k][SLOT_W-1:0];
      assign line_uncorr[k] = out_status[k] == ECC_UNCORR;
    end

    vt_rdret_rob #(
        .NUM_SUBCH(NUM_SUBCH),
        .ROB_DEPTH(ROB_DEPTH)
    ) u_rob (
        .clk        (clk),
        .rst_n      (rst_n),
        .rob        (rob[n]),
        .line_valid (line_valid),
        .line_slot  (line_slot),
        .line_data  (out_data),
        .line_uncorr(line_uncorr),
        .rid        (rid[n]),
        .rdata      (rdata[n]),
        .rresp      (rresp[n]),
        .rlast      (rlast[n]),
        .rvalid     (rvalid[n]),
        .rready     (rready[n])
    );
  end

endmodule
