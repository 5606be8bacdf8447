// Read return queue of one subchannel. Tags pushed at RD or MRR issue and the decoded lines
// share one ring of RDQ_DEPTH entries with three pointers (issue, arrival, exit). Lines are
// written into a RAM on arrival, where the error event goes out too, and leave in order when
// the top grants the head its destination; each exit returns one credit to the scheduler.
module vt_rdret_rdq
  import vt_pkg::*;
#(
    parameter int unsigned SUBCH_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    vt_rdtag_if.rdret  rdtag,
    vt_rdline_if.rdret rdline,
    vt_eccev_if.rdret  eccev,
    vt_merge_if.rdret  merge,

    // Head of the queue, and its exit
    output logic           head_valid,
    output vt_rdtag_kind_e head_kind,
    input  logic           head_exit,

    // Line leaving the queue, one cycle after its exit
    output logic                        out_valid,
    output vt_rdtag_kind_e              out_kind,
    output logic           [PORT_W-1:0] out_port,
    output logic           [ TAG_W-1:0] out_tag,
    output logic           [LINE_W-1:0] out_data,
    output vt_ecc_status_e              out_status,

    // Scrub line
    output logic                        scrub_valid,
    output vt_ecc_status_e              scrub_status,
    output logic           [LINE_W-1:0] scrub_data
);

  localparam int unsigned INDEX_W = $clog2(RDQ_DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned RAM_W = LINE_W + STATUS_W;

  // Tag ring
  vt_rdtag_t [RDQ_DEPTH-1:0] tags;
  logic [PTR_W-1:0] issue_ptr;
  logic [PTR_W-1:0] arrive_ptr;
  logic [PTR_W-1:0] exit_ptr;
  // verilator lint_off UNUSEDSIGNAL
  // The address and kind are read on arrival, the routing fields at exit.
  vt_rdtag_t arrive_tag;
  vt_rdtag_t exit_tag;
  // verilator lint_on UNUSEDSIGNAL

  assign arrive_tag = tags[arrive_ptr[INDEX_W-1:0]];
  assign exit_tag   = tags[exit_ptr[INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_ptr  <= '0;
      arrive_ptr <= '0;
      exit_ptr   <= '0;
    end else begin
      if (rdtag.push) issue_ptr <= issue_ptr + 1'b1;
      if (rdline.valid) arrive_ptr <= arrive_ptr + 1'b1;
      if (head_exit) exit_ptr <= exit_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rdtag.push) tags[issue_ptr[INDEX_W-1:0]] <= rdtag.tag;
  end

  // Line RAM
  logic [RAM_W-1:0] arrive_word;
  logic [RAM_W-1:0] exit_word;

  // An MRR line keeps its raw byte, because its ECC lanes are not a codeword
  always_comb begin
    arrive_word = {STATUS_W'(rdline.status), rdline.data};
    if (arrive_tag.kind == RDTAG_MRR) begin
      arrive_word[MR_DATA_W-1:0] = rdline.mrr_data;
    end
  end

  vt_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(RDQ_DEPTH)
  ) u_line_ram (
      .clk  (clk),
      .we   (rdline.valid),
      .waddr(arrive_ptr[INDEX_W-1:0]),
      .wdata(arrive_word),
      .wbe  ('1),
      .re   (head_exit),
      .raddr(exit_ptr[INDEX_W-1:0]),
      .rdata(exit_word)
  );

  // Error event per decoded line; MRR lines carry no ECC
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eccev.valid <= 1'b0;
    end else begin
      eccev.valid <= rdline.valid && arrive_tag.kind != RDTAG_MRR;
    end
  end

  always_ff @(posedge clk) begin
    if (rdline.valid) begin
      eccev.status   <= rdline.status;
      eccev.syndrome <= rdline.syndrome;
      eccev.addr     <= arrive_tag.addr;
      eccev.kind     <= arrive_tag.kind;
    end
  end

  assign eccev.subch = SUBCH_W'(SUBCH_INDEX);

  // Head and exit
  assign head_valid = arrive_ptr != exit_ptr;
  assign head_kind = exit_tag.kind;
  assign rdtag.credit_return = head_exit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= head_exit;
    end
  end

  always_ff @(posedge clk) begin
    if (head_exit) begin
      out_kind <= exit_tag.kind;
      out_port <= exit_tag.port;
      out_tag  <= exit_tag.tag;
    end
  end

  assign out_data   = exit_word[LINE_W-1:0];
  assign out_status = vt_ecc_status_e'(exit_word[LINE_W+:$bits(vt_ecc_status_e)]);

  // verilator lint_off UNUSEDSIGNAL
  // The status byte is wider than the status.
  logic [STATUS_W-$bits(vt_ecc_status_e)-1:0] status_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign status_unused = exit_word[RAM_W-1:LINE_W+$bits(vt_ecc_status_e)];

  // Read-modify-write and scrub deliveries
  // A scrub merges like a partial write with no bytes of its own, so the write queue
  // writes back a corrected line and retires a clean or uncorrectable one
  assign merge.valid = out_valid && (out_kind == RDTAG_RMW || out_kind == RDTAG_SCRUB);
  assign merge.wq_idx = out_tag[WQ_IDX_W-1:0];
  assign merge.data = out_data;
  assign merge.status = out_status;

  assign scrub_valid = out_valid && out_kind == RDTAG_SCRUB;
  assign scrub_status = out_status;
  assign scrub_data = out_data;

endmodule
