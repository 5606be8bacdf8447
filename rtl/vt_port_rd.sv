// Read side of one AXI port: AR queue, line splitter, address decode and reorder-slot allocation.
// The splitter hands out one line segment per cycle, where a segment is the run of beats that
// fall in one line without wrapping, so the beats of a descriptor always climb inside its line.
// Each segment is decoded on its way into the segment register, takes its reorder slot in AR
// order from there and then waits in its subchannel's FIFO. An out-of-range segment sends only
// its descriptor.
module vt_port_rd
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned PORT_INDEX = 0,
    localparam int unsigned READS_W = $clog2(AXI_MAX_READS + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   traffic_en,
    input logic                   hash_en,
    input logic                   lat_class,
    input logic [AXI_ADDR_W-1:20] capacity_mb,

    // AXI read address
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic                   rd_burst_done,

    // Reorder-slot allocation
    output logic                     alloc_valid,
    input  logic                     alloc_ready,
    input  logic [    ROB_IDX_W-1:0] alloc_slot,
    output logic [     AXI_ID_W-1:0] alloc_id,
    output logic                     alloc_decerr,
    output logic [LINE_OFFSET_W-1:0] alloc_offset,
    output logic [   AXI_SIZE_W-1:0] alloc_size,
    output logic [  LINE_OFFSET_W:0] alloc_beats,
    output logic                     alloc_last,

    // Read line requests
    output logic    [NUM_SUBCH-1:0] rd_valid,
    input  logic    [NUM_SUBCH-1:0] rd_ready,
    output vt_req_t [NUM_SUBCH-1:0] rd_req,

    // Checker taps
    output logic [NUM_SUBCH-1:0] line_push,
    output logic [NUM_SUBCH-1:0] line_full,
    output logic [  READS_W-1:0] reads_outstanding
);

  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned LINE_FIFO_DEPTH = 4;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned SEG_W = LINE_OFFSET_W + 1;
  localparam int unsigned LINE_NUM_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned WRAP_W = 9;
  localparam int unsigned WRAP_LINES_W = WRAP_W - LINE_OFFSET_W;
  localparam int unsigned WRAP_LEN_W = 4;
  localparam int unsigned REQ_W = $bits(vt_req_t);
  localparam logic [LINE_OFFSET_W-1:0] LINE_MASK = '1;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
  } ar_entry_t;

  // AR queue and outstanding count
  ar_entry_t ar_push_entry;
  ar_entry_t ar_head;
  logic ar_fire;
  logic ar_pop;
  logic ar_not_empty;
  logic ar_full;

  assign s_axi_arready = traffic_en && !ar_full && (reads_outstanding < READS_W'(AXI_MAX_READS));
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign ar_push_entry = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize,
          burst: s_axi_arburst
      };

  vt_port_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
      .push_data(ar_push_entry),
      .pop      (ar_pop),
      .head     (ar_head),
      .not_empty(ar_not_empty),
      .full     (ar_full)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding <= '0;
    end else if (ar_fire && !rd_burst_done) begin
      reads_outstanding <= reads_outstanding + 1'b1;
    end else if (!ar_fire && rd_burst_done) begin
      reads_outstanding <= reads_outstanding - 1'b1;
    end
  end

  // Burst set-up from the queue head
  logic [LINE_OFFSET_W-1:0] head_offset;
  logic [LINE_OFFSET_W-1:0] head_size_mask;
  logic [WRAP_W-1:0] head_wrap_mask;
  logic head_fixed;
  logic head_wrap;
  logic head_wrap_small;
  logic [LINE_OFFSET_W-1:0] head_room_mask;
  logic [SEG_W-1:0] head_room;
  logic [SEG_W-1:0] head_line_beats;

  assign head_offset = ar_head.addr[LINE_OFFSET_W-1:0];
  assign head_size_mask = ~(LINE_MASK << ar_head.size);
  assign head_fixed = ar_head.burst == BURST_FIXED;
  assign head_wrap = ar_head.burst == BURST_WRAP;
  assign head_wrap_mask = (WRAP_W'(ar_head.len[WRAP_LEN_W-1:0]) << ar_head.size) | WRAP_W'(head_size_mask);
  assign head_wrap_small = head_wrap && (head_wrap_mask[WRAP_W-1:LINE_OFFSET_W] == '0);

  // Beats up to the end of the line, or of the wrap boundary when it lies inside the line
  assign head_room_mask = head_wrap_small ? head_wrap_mask[LINE_OFFSET_W-1:0] : LINE_MASK;
  assign head_room = head_fixed ? SEG_W'(1) : SEG_W'(LINE_OFFSET_W'(head_room_mask & ~head_offset) >> ar_head.size) + 1'b1;
  assign head_line_beats = head_fixed ? SEG_W'(1) : SEG_W'(LINE_MASK >> ar_head.size) + 1'b1;

  // Splitter state
  logic busy;
  logic [LINE_NUM_W-1:0] line;
  logic beyond;
  logic [LINE_OFFSET_W-1:0] offset;
  logic [BEATS_W-1:0] left;
  logic [SEG_W-1:0] room;
  logic [SEG_W-1:0] line_beats;
  logic [AXI_SIZE_W-1:0] size;
  logic [AXI_ID_W-1:0] id;
  logic fixed;
  logic wrap;
  logic wrap_small;
  logic [WRAP_LINES_W-1:0] wrap_lines;
  logic [LINE_OFFSET_W-1:0] wrap_base_mask;

  logic seg_fire;
  logic seg_last;
  logic [SEG_W-1:0] seg_beats;
  logic [LINE_NUM_W-1:0] line_inc;
  logic line_carry;
  logic [LINE_NUM_W-1:0] line_step_mask;
  logic [LINE_NUM_W-1:0] next_line;
  logic burst_end;
  logic load;

  logic seg_valid;
  logic seg_take;

  assign seg_last = BEATS_W'(room) >= left;
  assign seg_beats = seg_last ? SEG_W'(left) : room;
  assign seg_fire = busy && seg_take;
  assign burst_end = seg_fire && seg_last;
  assign load = ar_not_empty && (!busy || burst_end);
  assign ar_pop = load;

  // Next line: INCR steps, a large WRAP steps inside its boundary, FIXED and a small WRAP stay
  assign {line_carry, line_inc} = {1'b0, line} + 1'b1;
  assign line_step_mask = wrap ? LINE_NUM_W'(wrap_lines) : '1;
  assign next_line = (line & ~line_step_mask) | (line_inc & line_step_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (load) begin
      busy <= 1'b1;
    end else if (burst_end) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      line           <= ar_head.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      beyond         <= 1'b0;
      offset         <= head_offset;
      left           <= BEATS_W'(ar_head.len) + 1'b1;
      room           <= head_room;
      line_beats     <= head_line_beats;
      size           <= ar_head.size;
      id             <= ar_head.id;
      fixed          <= head_fixed;
      wrap           <= head_wrap;
      wrap_small     <= head_wrap_small;
      wrap_lines     <= head_wrap_mask[WRAP_W-1:LINE_OFFSET_W];
      wrap_base_mask <= ~head_wrap_mask[LINE_OFFSET_W-1:0];
    end else if (seg_fire) begin
      left <= left - BEATS_W'(room);
      room <= line_beats;
      if (wrap_small) begin
        offset <= offset & wrap_base_mask;
      end else if (!fixed) begin
        line   <= next_line;
        beyond <= beyond || (line_carry && !wrap);
        offset <= '0;
      end
    end
  end

  // Decode ahead of the segment register
  logic [SUBCH_W-1:0] line_subch;
  vt_line_addr_t line_addr;
  logic line_decerr;

  vt_port_decode #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_decode (
      .line       (line),
      .beyond     (beyond),
      .hash_en    (hash_en),
      .capacity_mb(capacity_mb),
      .subch      (line_subch),
      .addr       (line_addr),
      .decerr     (line_decerr)
  );

  // Segment register
  logic [SUBCH_W-1:0] seg_subch;
  vt_line_addr_t seg_addr;
  logic seg_decerr;
  logic [AXI_ID_W-1:0] seg_id;
  logic [LINE_OFFSET_W-1:0] seg_offset;
  logic [AXI_SIZE_W-1:0] seg_size;
  logic [SEG_W-1:0] seg_count;
  logic seg_is_last;
  logic alloc_fire;

  assign seg_take = !seg_valid || alloc_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_valid <= 1'b0;
    end else if (seg_take) begin
      seg_valid <= busy;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_fire) begin
      seg_subch   <= line_subch;
      seg_addr    <= line_addr;
      seg_decerr  <= line_decerr;
      seg_id      <= id;
      seg_offset  <= offset;
      seg_size    <= size;
      seg_count   <= seg_beats;
      seg_is_last <= seg_last;
    end
  end

  // Slot allocation
  logic [NUM_SUBCH-1:0] subch_select;
  vt_req_t seg_req;

  always_comb begin
    subch_select = '0;
    subch_select[seg_subch] = 1'b1;
  end

  assign alloc_valid = seg_valid && (seg_decerr || !(|(line_full & subch_select)));
  assign alloc_fire = alloc_valid && alloc_ready;
  assign alloc_id = seg_id;
  assign alloc_decerr = seg_decerr;
  assign alloc_offset = seg_offset;
  assign alloc_size = seg_size;
  assign alloc_beats = seg_count;
  assign alloc_last = seg_is_last;

  assign seg_req = '{
          port: PORT_W'(PORT_INDEX),
          write: 1'b0,
          partial: 1'b0,
          scrub: 1'b0,
          lat_class: lat_class,
          addr: seg_addr,
          tag: TAG_W'(alloc_slot)
      };

  // Per-subchannel line FIFOs
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_line_fifo
    logic not_empty;

    assign line_push[s] = alloc_fire && !seg_decerr && subch_select[s];

    vt_port_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(LINE_FIFO_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (line_push[s]),
        .push_data(seg_req),
        .pop      (rd_valid[s] && rd_ready[s]),
        .head     (rd_req[s]),
        .not_empty(not_empty),
        .full     (line_full[s])
    );

    assign rd_valid[s] = not_empty;
  end

endmodule
