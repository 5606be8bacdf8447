// Read return: per-subchannel read queues (vt_rdret_rdq) feed per-port reorder buffers and R
// channels (vt_rdret_rob), read-modify-write merges, scrub lines and MRR data. Each cycle a
// port's buffer takes one line; when the heads of several queues want the same port, the
// port's round-robin pointer picks one and the others wait in their queues. MRR heads share
// the single MRR output the same way.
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
  logic [NUM_SUBCH-1:0][PORT_W-1:0] head_port;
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
        .head_port   (head_port[k]),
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

  // Destination of every head: a port buffer, the MRR output, or free (merge and scrub)
  logic [NUM_PORTS-1:0][NUM_SUBCH-1:0] port_want;
  logic [NUM_PORTS-1:0][NUM_SUBCH-1:0] port_grant;
  logic [NUM_SUBCH-1:0] mrr_want;
  logic [NUM_SUBCH-1:0] mrr_grant;
  logic [NUM_SUBCH-1:0] any_port_grant;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_want
    assign mrr_want[k] = head_valid[k] && head_kind[k] == RDTAG_MRR;
    for (genvar n = 0; n < NUM_PORTS; n++) begin : g_port
      assign port_want[n][k] = head_valid[k] && head_kind[k] == RDTAG_PORT &&
          head_port[k] == PORT_W'(n);
    end
  end

  for (genvar n = 0; n <= NUM_PORTS; n++) begin : g_share
    logic [  NUM_SUBCH-1:0] want;
    logic [  NUM_SUBCH-1:0] grant;
    logic [SUBCH_IDX_W-1:0] last;

    if (n < NUM_PORTS) begin : g_port
      assign want = port_want[n];
      assign port_grant[n] = grant;
    end else begin : g_mrr
      assign want = mrr_want;
      assign mrr_grant = grant;
    end

    // Round-robin from the last granted queue
    always_comb begin
      grant = '0;
      for (int step = 1; step <= NUM_SUBCH; step++) begin
        int unsigned k;
        k = int'(last) + step;
        if (k >= NUM_SUBCH) k -= NUM_SUBCH;
        if (grant == '0 && want[k]) grant[k] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last <= '0;
      end else begin
        for (int k = 0; k < NUM_SUBCH; k++) begin
          if (grant[k]) last <= SUBCH_IDX_W'(k);
        end
      end
    end
  end

  always_comb begin
    any_port_grant = '0;
    for (int n = 0; n < NUM_PORTS; n++) any_port_grant |= port_grant[n];
  end

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_exit
    always_comb begin
      unique case (head_kind[k])
        RDTAG_PORT: head_exit[k] = any_port_grant[k];
        RDTAG_MRR: head_exit[k] = mrr_grant[k];
        default: head_exit[k] = head_valid[k];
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
    logic line_valid;
    logic [SLOT_W-1:0] line_slot;
    logic [LINE_W-1:0] line_data;
    logic line_uncorr;

    always_comb begin
      line_valid  = 1'b0;
      line_slot   = '0;
      line_data   = out_data[0];
      line_uncorr = 1'b0;
      for (int k = 0; k < NUM_SUBCH; k++) begin
        if (out_valid[k] && out_kind[k] == RDTAG_PORT && out_port[k] == PORT_W'(n)) begin
          line_valid  = 1'b1;
          line_slot   = out_tag[k][SLOT_W-1:0];
          line_data   = out_data[k];
          line_uncorr = out_status[k] == ECC_UNCORR;
        end
      end
    end

    vt_rdret_rob #(
        .ROB_DEPTH(ROB_DEPTH)
    ) u_rob (
        .clk        (clk),
        .rst_n      (rst_n),
        .rob        (rob[n]),
        .line_valid (line_valid),
        .line_slot  (line_slot),
        .line_data  (line_data),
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
