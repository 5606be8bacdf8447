// Formal harness for vt_rdret with one port and one subchannel, vt_rdret_chk bound.
// With WHOLE 0 the reorder buffer stands alone and takes each line at its RD.
module vt_rdret_formal
  import vt_pkg::*;
#(
    parameter int unsigned ROB_DEPTH = 4,
    parameter int unsigned IDS       = 2,
    parameter bit          WHOLE     = 1
) (
    input logic clk,
    input logic rst_n,

    // AR side: one line per allocation
    input logic                   alloc_valid,
    input logic [$clog2(IDS)-1:0] alloc_id,
    input logic                   alloc_decerr,
    input logic                   alloc_upper,
    input logic                   alloc_two,
    input logic                   alloc_last,

    // RD issue of an allocated slot, and the decoded line in RD order
    input logic                                   push,
    input logic           [$clog2(ROB_DEPTH)-1:0] push_slot,
    input logic                                   line_valid,
    input vt_ecc_status_e                         line_status,

    input logic rready
);

  localparam int unsigned SLOT_W = $clog2(ROB_DEPTH);
  localparam int unsigned FLIGHT_W = $clog2(ROB_DEPTH + 1);
  localparam logic [AXI_SIZE_W-1:0] FULL_BEAT = AXI_SIZE_W'($clog2(AXI_DATA_W / 8));

  vt_rob_if rob[1] ();
  vt_rdtag_if rdtag[1] ();
  vt_rdline_if rdline[1] ();
  vt_merge_if merge[1] ();
  vt_eccev_if eccev[1] ();
  vt_mrr_if mrr ();

  vt_cfg_t cfg;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;
  logic rvalid;
  logic scrub_valid;
  vt_ecc_status_e [0:0] scrub_status;
  logic [LINE_W-1:0] scrub_data;

  assign cfg = '0;

  // Full-width beats, two from the start of the line or one from its upper half
  assign rob[0].alloc_valid = alloc_valid;
  assign rob[0].alloc_id = AXI_ID_W'(alloc_id);
  assign rob[0].alloc_decerr = alloc_decerr;
  assign rob[0].alloc_offset = alloc_upper ? LINE_OFFSET_W'(AXI_DATA_W / 8) : '0;
  assign rob[0].alloc_size = FULL_BEAT;
  assign rob[0].alloc_beats  = (alloc_two && !alloc_upper) ? (LINE_OFFSET_W + 1)'(2) : (LINE_OFFSET_W + 1)'(1);
  assign rob[0].alloc_last = alloc_last;

  always_comb begin
    rdtag[0].push = push;
    rdtag[0].tag = '0;
    rdtag[0].tag.kind = RDTAG_PORT;
    rdtag[0].tag.tag = TAG_W'(push_slot);
  end

  assign rdline[0].valid    = line_valid;
  assign rdline[0].data     = '0;
  assign rdline[0].status   = line_status;
  assign rdline[0].syndrome = '0;
  assign rdline[0].mrr_data = '0;

  if (WHOLE) begin : g_whole
    vt_rdret #(
        .NUM_PORTS(1),
        .NUM_SUBCH(1),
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
  end else begin : g_rob
    vt_rdret_rob #(
        .NUM_SUBCH(1),
        .ROB_DEPTH(ROB_DEPTH)
    ) u_rob (
        .clk        (clk),
        .rst_n      (rst_n),
        .rob        (rob[0]),
        .line_valid (push),
        .line_slot  (SLOT_W'(push_slot)),
        .line_data  ('0),
        .line_uncorr(line_status == ECC_UNCORR),
        .rid        (rid),
        .rdata      (rdata),
        .rresp      (rresp),
        .rlast      (rlast),
        .rvalid     (rvalid),
        .rready     (rready)
    );

    assign rdtag[0].credit_return = 1'b0;
    assign scrub_valid = 1'b0;
  end

  // Slots allocated without DECERR wait for their RD, and RDs wait for their line
  logic [ROB_DEPTH-1:0] need_rd;
  logic [FLIGHT_W-1:0] in_flight;
  logic alloc_fire;

  assign alloc_fire = alloc_valid && rob[0].alloc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_rd   <= '0;
      in_flight <= '0;
    end else begin
      for (int unsigned s = 0; s < ROB_DEPTH; s++) begin
        if (alloc_fire && !alloc_decerr && rob[0].alloc_slot == ROB_IDX_W'(s)) need_rd[s] <= 1'b1;
        else if (push && push_slot == SLOT_W'(s)) need_rd[s] <= 1'b0;
      end
      in_flight <= in_flight + FLIGHT_W'(push) - FLIGHT_W'(line_valid);
    end
  end

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Scheduler and read path contracts: an RD only for a slot that waits for
  // one, a line at least a cycle after its RD
  always_comb begin
    if (!started) assume (!rst_n);
    if (push) assume (need_rd[push_slot]);
    if (line_valid) assume (WHOLE && in_flight != '0);
  end

endmodule
