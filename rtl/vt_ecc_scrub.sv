// Patrol scrubber of one subchannel. It walks the subchannel's lines below the capacity in
// address order and offers one read-modify-write scrub to admission per interval; the write
// queue and the read return do the rest (write-back of corrected lines, retirement otherwise).
// We only count scrubs whose read has not come back, so that a pass ends once every read of
// it has returned, and then start over at line 0.
module vt_ecc_scrub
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
    // verilator lint_off UNUSEDSIGNAL
    // Only the scrub, mode, hash and capacity fields are read.
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic    enable,

    // Admission
    output logic    req_valid,
    output vt_req_t req,
    input  logic    req_ready,

    // Scrub read returned from the read queue
    input logic done,

    // Status
    output logic [STATUS_W-1:0] line_addr,
    output logic [STATUS_W-1:0] passes
);

  localparam int unsigned SUBCH_BITS = NUM_SUBCH > 1 ? $clog2(NUM_SUBCH) : 0;
  localparam int unsigned LINE_NUMBER_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned INDEX_W = LINE_NUMBER_W - SUBCH_BITS;
  localparam int unsigned OUTSTANDING_MAX = WQ_DEPTH / 4;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);

  logic running;

  assign running = enable && cfg.scrub_en && !cfg.timing_safe;

  // Walk position and its decode
  logic          [      INDEX_W-1:0] index_q;
  logic          [LINE_NUMBER_W-1:0] line;
  logic          [      SUBCH_W-1:0] decode_subch;
  vt_line_addr_t                     decode_addr;
  logic                              decode_beyond;

  if (SUBCH_BITS > 0) begin : g_subch_bits
    assign line = {index_q, SUBCH_BITS'(SUBCH_INDEX)};
  end else begin : g_one_subch
    assign line = index_q;
  end

  vt_port_decode #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_decode (
      .line       (line),
      .beyond     (1'b0),
      .hash_en    (cfg.hash_en),
      .capacity_mb(cfg.capacity_mb),
      .subch      (decode_subch),
      .addr       (decode_addr),
      .decerr     (decode_beyond)
  );

  // verilator lint_off UNUSEDSIGNAL
  // The subchannel bits are this scrubber's own.
  logic unused_subch;
  assign unused_subch = ^decode_subch;
  // verilator lint_on UNUSEDSIGNAL

  // The decode is registered; decoded_q drops for the cycle after the index moves
  vt_line_addr_t addr_q;
  logic          beyond_q;
  logic          decoded_q;
  logic          advance;
  logic          wrap;

  always_ff @(posedge clk) begin
    addr_q   <= decode_addr;
    beyond_q <= decode_beyond;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_q <= 1'b0;
    end else begin
      decoded_q <= !(advance || wrap);
    end
  end

  // Interval
  logic [LONG_CYC_W-1:0] interval;
  logic [LONG_CYC_W-1:0] remaining_q;

  assign interval = cfg.scrub_interval_cyc == '0 ? LONG_CYC_W'(1) : cfg.scrub_interval_cyc;

  always_ff @(posedge clk) begin
    if (!rst_n || !running || advance) begin
      remaining_q <= interval - 1'b1;
    end else if (remaining_q != '0) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // Scrubs out, read not yet returned
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic                     room;

  assign room = outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (advance && !done) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (done && !advance) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Request
  assign req_valid = running && decoded_q && !beyond_q && remaining_q == '0 && room;
  assign advance   = req_valid && req_ready;

  always_comb begin
    req       = '0;
    req.write = 1'b1;
    req.scrub = 1'b1;
    req.addr  = addr_q;
  end

  // A line at or above the capacity ends the pass once every read is back. With a zero
  // capacity there is nothing to walk and no pass is counted.
  assign wrap = decoded_q && beyond_q && index_q != '0 && outstanding_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
      passes  <= '0;
    end else begin
      if (advance) begin
        index_q <= index_q + 1'b1;
      end else if (wrap) begin
        index_q <= '0;
      end
      if (wrap && passes != '1) begin
        passes <= passes + 1'b1;
      end
    end
  end

  assign line_addr = STATUS_W'(line);

endmodule
