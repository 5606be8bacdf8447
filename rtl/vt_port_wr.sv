// Write side of one AXI port: AW queue, beat staging into lines, address decode and line FIFOs.
// Every W beat is placed by its own address into a 64-byte line buffer with a 64-bit strobe
// mask, and the line is closed when the next beat leaves it, at the end of the burst, or after
// every beat of a FIXED burst. A WRAP burst that starts inside a line parks that line's first
// part and picks it up again when it comes back, so the line closes once, with the last beat.
// The line is decoded as it closes. From the closed-line register it
// goes to its subchannel's FIFO as a full or partial write, or straight to the tracker when it is
// out of range or has no strobe set.
module vt_port_wr
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH  = 2,
    parameter int unsigned NUM_RANKS  = 2,
    parameter int unsigned PORT_INDEX = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   traffic_en,
    input logic                   hash_en,
    input logic                   lat_class,
    input logic [AXI_ADDR_W-1:20] capacity_mb,

    // AXI write address and data
    input  logic [ AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [ AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,

    // Write tracker
    input  logic              tracker_free,
    input  logic [WTAG_W-1:0] aw_tag,
    output logic              aw_fire,
    output logic              line_done,
    output logic [WTAG_W-1:0] line_tag,
    output logic              line_counted,
    output logic              line_decerr,
    output logic              line_last,

    // Write line requests
    output logic    [NUM_SUBCH-1:0]                 wr_valid,
    input  logic    [NUM_SUBCH-1:0]                 wr_ready,
    output vt_req_t [NUM_SUBCH-1:0]                 wr_req,
    output logic    [NUM_SUBCH-1:0][    LINE_W-1:0] wr_data,
    output logic    [NUM_SUBCH-1:0][LINE_BYTES-1:0] wr_strb,

    // Checker taps
    output logic [NUM_SUBCH-1:0] line_push,
    output logic [NUM_SUBCH-1:0] line_full
);

  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned LINE_FIFO_DEPTH = 2;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned LINE_NUM_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);
  localparam int unsigned WRAP_W = 9;
  localparam int unsigned WRAP_LINES_W = WRAP_W - LINE_OFFSET_W;
  localparam int unsigned WRAP_LEN_W = 4;
  localparam logic [LINE_OFFSET_W-1:0] LINE_MASK = '1;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [WTAG_W-1:0]      tag;
  } aw_entry_t;

  typedef struct packed {
    vt_req_t               req;
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strb;
  } line_entry_t;

  // AW queue
  aw_entry_t aw_push_entry;
  aw_entry_t aw_head;
  logic aw_pop;
  logic aw_not_empty;
  logic aw_full;

  assign s_axi_awready = traffic_en && !aw_full && tracker_free;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign aw_push_entry = '{
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize,
          burst: s_axi_awburst,
          tag: aw_tag
      };

  vt_port_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(aw_push_entry),
      .pop      (aw_pop),
      .head     (aw_head),
      .not_empty(aw_not_empty),
      .full     (aw_full)
  );

  // Burst state
  logic active;
  logic [LINE_NUM_W-1:0] line;
  logic beyond;
  logic [LINE_OFFSET_W-1:0] offset;
  logic [BEATS_W-1:0] left;
  logic [AXI_SIZE_W-1:0] size;
  logic fixed;
  logic wrap;
  logic wrap_small;
  logic [WRAP_W-1:0] wrap_mask;
  logic [WTAG_W-1:0] tag;
  logic split;
  logic on_first;
  logic [WRAP_LINES_W-1:0] first_line;

  logic [LINE_OFFSET_W-1:0] head_size_mask;
  logic [WRAP_W-1:0] head_wrap_mask;
  logic head_wrap_small;
  logic head_split;
  logic w_fire;
  logic last_beat;
  logic load;

  assign head_size_mask = ~(LINE_MASK << aw_head.size);
  assign head_wrap_mask = (WRAP_W'(aw_head.len[WRAP_LEN_W-1:0]) << aw_head.size) | WRAP_W'(head_size_mask);
  assign head_wrap_small = (aw_head.burst == BURST_WRAP) && (head_wrap_mask[WRAP_W-1:LINE_OFFSET_W] == '0);
  assign head_split = (aw_head.burst == BURST_WRAP) && !head_wrap_small &&
      ((aw_head.addr[LINE_OFFSET_W-1:0] & ~head_size_mask) != '0);
  assign last_beat = left == BEATS_W'(1);
  assign load = aw_not_empty && (!active || (w_fire && last_beat));
  assign aw_pop = load;

  // Beat placement
  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [LINE_OFFSET_W-1:0] offset_aligned;
  logic [LINE_OFFSET_W-1:0] beat_end;
  logic [LANE_W-1:0] lane_offset;
  logic [LANE_W-1:0] lane_size_mask;
  logic [AXI_STRB_W-1:0] lanes;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic [LINE_BYTES-1:0] beat_mask;
  logic line_end;
  logic park;
  logic rejoin;
  logic close_line;

  assign size_mask = ~(LINE_MASK << size);
  assign offset_aligned = offset & ~size_mask;
  assign beat_end = offset_aligned | size_mask;
  assign line_end = beat_end == LINE_MASK;
  assign park = on_first && line_end && !last_beat;
  assign close_line = last_beat || fixed || (line_end && !wrap_small && !park);
  assign lane_offset = offset[LANE_W-1:0];
  assign lane_size_mask = size_mask[LANE_W-1:0];

  // A lane belongs to the beat when it sits in the beat's size container at or above its address
  always_comb begin
    for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
      lanes[lane] = ((LANE_W'(lane) & ~lane_size_mask) == (lane_offset & ~lane_size_mask))
          && (LANE_W'(lane) >= lane_offset);
    end
  end

  assign beat_strb = s_axi_wstrb & lanes;
  assign beat_mask = offset[LANE_W] ? {beat_strb, AXI_STRB_W'(0)} : {AXI_STRB_W'(0), beat_strb};

  // Line buffer merge
  logic [LINE_W-1:0] stage_data;
  logic [LINE_BYTES-1:0] stage_mask;
  logic [LINE_W-1:0] merged_data;
  logic [LINE_BYTES-1:0] merged_mask;
  logic [LINE_W-1:0] first_data;
  logic [LINE_BYTES-1:0] first_mask;

  assign merged_mask = stage_mask | beat_mask;
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      merged_data[8*byte_index+:8] = beat_mask[byte_index]
          ? s_axi_wdata[8*(byte_index%AXI_STRB_W)+:8] : stage_data[8*byte_index+:8];
    end
  end

  // Next beat address
  logic [LINE_OFFSET_W:0] incr_sum;
  logic [LINE_NUM_W-1:0] line_inc;
  logic line_carry;
  logic [WRAP_W-1:0] wrap_addr;
  logic [WRAP_W-1:0] wrap_sum;
  logic [WRAP_W-1:0] wrap_next;

  assign incr_sum = {1'b0, offset_aligned} + ((LINE_OFFSET_W + 1)'(1) << size);
  assign {line_carry, line_inc} = {1'b0, line} + 1'b1;
  assign wrap_addr = {line[WRAP_LINES_W-1:0], offset_aligned};
  assign wrap_sum = wrap_addr + (WRAP_W'(1) << size);
  assign wrap_next = (wrap_addr & ~wrap_mask) | (wrap_sum & wrap_mask);

  // Return of a split WRAP to its first line
  assign rejoin = split && !on_first && line_end && !last_beat &&
      (wrap_next[WRAP_W-1:LINE_OFFSET_W] == first_line);

  // Decode of the current line
  logic [SUBCH_W-1:0] line_subch;
  vt_line_addr_t line_addr;
  logic line_out_of_range;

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
      .decerr     (line_out_of_range)
  );

  // Closed line register
  logic held_valid;
  logic [SUBCH_W-1:0] held_subch;
  vt_line_addr_t held_addr;
  logic held_decerr;
  logic held_empty;
  logic held_full;
  logic [LINE_W-1:0] held_data;
  logic [LINE_BYTES-1:0] held_mask;
  logic [WTAG_W-1:0] held_tag;
  logic held_last;
  logic held_advance;
  logic held_space;

  assign held_space = !held_valid || held_advance;
  assign s_axi_wready = traffic_en && active && (!close_line || held_space);
  assign w_fire = s_axi_wvalid && s_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      on_first   <= 1'b0;
      stage_mask <= '0;
    end else begin
      if (load) begin
        active <= 1'b1;
      end else if (w_fire && last_beat) begin
        active <= 1'b0;
      end
      if (load) begin
        on_first <= head_split;
      end else if (w_fire && park) begin
        on_first <= 1'b0;
      end
      if (w_fire) begin
        if (rejoin) begin
          stage_mask <= first_mask;
        end else if (close_line || park) begin
          stage_mask <= '0;
        end else begin
          stage_mask <= merged_mask;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire && rejoin) begin
      stage_data <= first_data;
    end else if (w_fire && !close_line) begin
      stage_data <= merged_data;
    end
  end

  // Parked first line
  always_ff @(posedge clk) begin
    if (w_fire && park) begin
      first_data <= merged_data;
      first_mask <= merged_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      line <= aw_head.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      beyond <= 1'b0;
      offset <= aw_head.addr[LINE_OFFSET_W-1:0];
      left <= BEATS_W'(aw_head.len) + 1'b1;
      size <= aw_head.size;
      fixed <= aw_head.burst == BURST_FIXED;
      wrap <= aw_head.burst == BURST_WRAP;
      wrap_small <= head_wrap_small;
      wrap_mask <= head_wrap_mask;
      tag <= aw_head.tag;
      split <= head_split;
      first_line <= aw_head.addr[WRAP_W-1:LINE_OFFSET_W];
    end else if (w_fire) begin
      left <= left - 1'b1;
      if (wrap) begin
        line[WRAP_LINES_W-1:0] <= wrap_next[WRAP_W-1:LINE_OFFSET_W];
        offset <= wrap_next[LINE_OFFSET_W-1:0];
      end else if (!fixed) begin
        offset <= incr_sum[LINE_OFFSET_W-1:0];
        if (incr_sum[LINE_OFFSET_W]) begin
          line   <= line_inc;
          beyond <= beyond || line_carry;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (w_fire && close_line) begin
      held_valid <= 1'b1;
    end else if (held_advance) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire && close_line) begin
      held_subch  <= line_subch;
      held_addr   <= line_addr;
      held_decerr <= line_out_of_range;
      held_empty  <= merged_mask == '0;
      held_full   <= &merged_mask;
      held_data   <= merged_data;
      held_mask   <= merged_mask;
      held_tag    <= tag;
      held_last   <= last_beat;
    end
  end

  // Classify and queue
  logic [NUM_SUBCH-1:0] subch_select;
  line_entry_t held_entry;

  always_comb begin
    subch_select = '0;
    subch_select[held_subch] = 1'b1;
  end

  assign held_advance = held_valid && (held_decerr || held_empty || !(|(line_full & subch_select)));

  assign held_entry = '{
          req: '{
              port: PORT_W'(PORT_INDEX),
              write: 1'b1,
              partial: !held_full,
              scrub: 1'b0,
              lat_class: lat_class,
              addr: held_addr,
              tag: TAG_W'(held_tag)
          },
          data: held_data,
          strb: held_mask
      };

  // Tracker report
  assign line_done = held_advance;
  assign line_tag = held_tag;
  assign line_counted = !held_decerr && !held_empty;
  assign line_decerr = held_decerr;
  assign line_last = held_last;

  // Per-subchannel line FIFOs
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_line_fifo
    line_entry_t head;
    logic not_empty;

    assign line_push[s] = held_advance && line_counted && subch_select[s];

    vt_port_fifo #(
        .WIDTH($bits(line_entry_t)),
        .DEPTH(LINE_FIFO_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (line_push[s]),
        .push_data(held_entry),
        .pop      (wr_valid[s] && wr_ready[s]),
        .head     (head),
        .not_empty(not_empty),
        .full     (line_full[s])
    );

    assign wr_valid[s] = not_empty;
    assign wr_req[s]   = head.req;
    assign wr_data[s]  = head.data;
    assign wr_strb[s]  = head.strb;
  end

endmodule
