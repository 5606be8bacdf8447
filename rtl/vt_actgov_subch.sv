// ACT counters of one subchannel, per port and bank, with the hot-bank maxima.
// Counters sit in a 1R1W RAM, several ports to a word, and are updated by a
// read-modify-write pipeline that takes one ACT per cycle. A valid bit per
// counter in flops clears the whole set at an epoch boundary. A second RAM with
// the same writes serves the register read so that its latency never depends on
// traffic.
module vt_actgov_subch
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 8,
    parameter  int unsigned NUM_RANKS  = 2,
    parameter  int unsigned COUNT_W    = 16,
    localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned BANKS      = NUM_RANKS * BANKS_PER_RANK,
    localparam int unsigned BANK_IDX_W = $clog2(BANKS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               epoch_end,
    input  logic                               act_valid,
    input  logic [PORT_IDX_W-1:0]              act_port,
    input  logic [BANK_IDX_W-1:0]              act_bank,
    input  logic [PORT_IDX_W-1:0]              sel_port,
    input  logic [BANK_IDX_W-1:0]              sel_bank,
    output logic [   COUNT_W-1:0]              sel_count,
    output logic [ NUM_PORTS-1:0][COUNT_W-1:0] hot_max,
    output logic [ NUM_PORTS-1:0][COUNT_W-1:0] hot_max_prev
);

  // Up to four counters share a 64-bit word, so a large build fills two 64x64 tiles
  localparam int unsigned MAX_LANES = 4;
  localparam int unsigned LANES = NUM_PORTS < MAX_LANES ? NUM_PORTS : MAX_LANES;
  localparam int unsigned LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam int unsigned WORD_PORTS = NUM_PORTS / LANES;
  localparam int unsigned WORDS = BANKS * WORD_PORTS;
  localparam int unsigned WORD_W = WORDS > 1 ? $clog2(WORDS) : 1;
  localparam int unsigned RAM_W = LANES * COUNT_W;
  localparam int unsigned RAM_BE_W = RAM_W / 8;
  localparam int unsigned COUNT_BE_W = COUNT_W / 8;
  localparam int unsigned COUNTERS = BANKS * NUM_PORTS;
  localparam int unsigned COUNTER_W = $clog2(COUNTERS);

  // Counter index {bank, port}, word index {bank, port / LANES}
  function automatic logic [COUNTER_W-1:0] counter_index(logic [BANK_IDX_W-1:0] bank,
                                                         logic [PORT_IDX_W-1:0] port);
    return COUNTER_W'(bank) * COUNTER_W'(NUM_PORTS) + COUNTER_W'(port);
  endfunction

  function automatic logic [WORD_W-1:0] word_index(logic [BANK_IDX_W-1:0] bank,
                                                   logic [PORT_IDX_W-1:0] port);
    return WORD_W'(counter_index(bank, port) >> $clog2(LANES));
  endfunction

  function automatic logic [LANE_W-1:0] lane_index(logic [LANE_W-1:0] port_low);
    return port_low & LANE_W'(LANES - 1);
  endfunction

  logic [  COUNTERS-1:0]              counted;

  // Stage 1: captured ACT, RAM read
  logic                               s1_valid;
  logic [PORT_IDX_W-1:0]              s1_port;
  logic [ COUNTER_W-1:0]              s1_counter;
  logic [    WORD_W-1:0]              s1_word;
  logic                               s1_counted;

  // Stage 2: increment and write
  logic                               s2_valid;
  logic [PORT_IDX_W-1:0]              s2_port;
  logic [ COUNTER_W-1:0]              s2_counter;
  logic [    WORD_W-1:0]              s2_word;
  logic                               s2_counted;
  logic [     RAM_W-1:0]              s2_rdata;
  logic [   COUNT_W-1:0]              s2_old;
  logic [   COUNT_W-1:0]              s2_new;
  logic [     RAM_W-1:0]              s2_wdata;
  logic [  RAM_BE_W-1:0]              s2_wbe;

  // Last write, for an ACT right behind one to the same counter
  logic                               last_valid;
  logic [ COUNTER_W-1:0]              last_counter;
  logic [   COUNT_W-1:0]              last_count;

  // Stage 3: maxima
  logic                               s3_valid;
  logic [PORT_IDX_W-1:0]              s3_port;
  logic [   COUNT_W-1:0]              s3_count;
  logic [ NUM_PORTS-1:0][COUNT_W-1:0] hot_max_next;

  // Register read
  logic [     RAM_W-1:0]              sel_rdata;
  logic [    LANE_W-1:0]              sel_lane_q;
  logic                               sel_counted_q;

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= act_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (act_valid) begin
      s1_port    <= act_port;
      s1_counter <= counter_index(act_bank, act_port);
      s1_word    <= word_index(act_bank, act_port);
    end
  end

  assign s1_counted = counted[s1_counter];

  // Stage 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_port    <= s1_port;
      s2_counter <= s1_counter;
      s2_word    <= s1_word;
      s2_counted <= s1_counted && !epoch_end;
    end
  end

  // The RAM read of stage 1 misses the write of the same cycle, hence the bypass
  always_comb begin
    s2_old = s2_rdata[COUNT_W*lane_index(LANE_W'(s2_port))+:COUNT_W];
    if (last_valid && last_counter == s2_counter) s2_old = last_count;
    else if (!s2_counted) s2_old = '0;
    s2_new = (s2_old == '1) ? s2_old : s2_old + 1'b1;
  end

  always_comb begin
    s2_wdata = '0;
    s2_wbe = '0;
    s2_wdata[COUNT_W*lane_index(LANE_W'(s2_port))+:COUNT_W] = s2_new;
    s2_wbe[COUNT_BE_W*lane_index(LANE_W'(s2_port))+:COUNT_BE_W] = '1;
  end

  vt_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(WORDS)
  ) u_count_ram (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(s2_word),
      .wdata(s2_wdata),
      .wbe  (s2_wbe),
      .re   (s1_valid),
      .raddr(s1_word),
      .rdata(s2_rdata)
  );

  // Same writes, read for the register
  vt_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(WORDS)
  ) u_read_ram (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(s2_word),
      .wdata(s2_wdata),
      .wbe  (s2_wbe),
      .re   (1'b1),
      .raddr(word_index(sel_bank, sel_port)),
      .rdata(sel_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || epoch_end) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      last_counter <= s2_counter;
      last_count   <= s2_new;
    end
  end

  // Valid bits: set by a write, all cleared at the epoch boundary
  always_ff @(posedge clk) begin
    if (!rst_n || epoch_end) begin
      counted <= '0;
    end else if (s2_valid) begin
      counted[s2_counter] <= 1'b1;
    end
  end

  // Stage 3: running hot-bank maximum per port, never a scan
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid && !epoch_end;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_port  <= s2_port;
      s3_count <= s2_new;
    end
  end

  always_comb begin
    hot_max_next = hot_max;
    if (s3_valid && s3_count > hot_max[s3_port]) hot_max_next[s3_port] = s3_count;
  end

  // The ACT in stage 2 at the boundary belongs to the old epoch
  logic [NUM_PORTS-1:0][COUNT_W-1:0] hot_max_closing;
  always_comb begin
    hot_max_closing = hot_max_next;
    if (s2_valid && s2_new > hot_max_next[s2_port]) hot_max_closing[s2_port] = s2_new;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_max      <= '0;
      hot_max_prev <= '0;
    end else if (epoch_end) begin
      hot_max      <= '0;
      hot_max_prev <= hot_max_closing;
    end else begin
      hot_max <= hot_max_next;
    end
  end

  // Register read: the valid bit is sampled with the RAM read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_counted_q <= 1'b0;
      sel_lane_q    <= '0;
    end else begin
      sel_counted_q <= counted[counter_index(sel_bank, sel_port)] && !epoch_end;
      sel_lane_q    <= lane_index(LANE_W'(sel_port));
    end
  end

  assign sel_count = sel_counted_q ? sel_rdata[COUNT_W*sel_lane_q+:COUNT_W] : '0;

endmodule
