// Reorder buffer and R channel of one port. Slots are taken in AR order from a registered
// free slot, and each slot records the slot of its ID allocated before it, so only the oldest
// slot of an ID can be sent. Every subchannel writes its lines into a line RAM of its own, so
// the buffer takes one line per subchannel per cycle. A sendable slot (oldest of its ID, with
// its line or a DECERR descriptor) is picked round-robin, its line and descriptor are read
// from RAM, and the held RAM outputs are formatted into beats on a registered R channel, one
// whole line before the next pick.
module vt_rdret_rob
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned ROB_DEPTH = 64,
    localparam int unsigned SLOT_W = $clog2(ROB_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    vt_rob_if.rdret rob,

    // Lines from the read queues, one per subchannel
    input logic [NUM_SUBCH-1:0]             line_valid,
    input logic [NUM_SUBCH-1:0][SLOT_W-1:0] line_slot,
    input logic [NUM_SUBCH-1:0][LINE_W-1:0] line_data,
    input logic [NUM_SUBCH-1:0]             line_uncorr,

    // AXI read data
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [AXI_RESP_W-1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned BEAT_W = LINE_OFFSET_W + 1;
  localparam int unsigned HALF_BIT = $clog2(AXI_DATA_W / 8);
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned DATA_RAM_W = LINE_W + STATUS_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    logic                     decerr;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [AXI_SIZE_W-1:0]    size;
    logic [BEAT_W-1:0]        beats;
    logic                     last;
  } desc_t;

  localparam int unsigned DESC_W = $bits(desc_t);

  // Inclusive prefix OR towards higher slots, in log depth
  function automatic logic [ROB_DEPTH-1:0] prefix_or(input logic [ROB_DEPTH-1:0] x);
    for (int unsigned d = 1; d < ROB_DEPTH; d *= 2) x = x | (x << d);
    return x;
  endfunction

  // One-hot to index, one OR tree per bit
  function automatic logic [SLOT_W-1:0] encode(input logic [ROB_DEPTH-1:0] onehot);
    logic [SLOT_W-1:0] index;
    for (int b = 0; b < SLOT_W; b++) begin
      logic [ROB_DEPTH-1:0] with_bit;
      for (int s = 0; s < ROB_DEPTH; s++) with_bit[s] = onehot[s] && s[b];
      index[b] = |with_bit;
    end
    return index;
  endfunction

  // Slot state
  logic [ROB_DEPTH-1:0] busy;
  logic [ROB_DEPTH-1:0] ready;
  logic [ROB_DEPTH-1:0] head;
  logic [ROB_DEPTH-1:0] tail;
  logic [ROB_DEPTH-1:0][AXI_ID_W-1:0] slot_id;
  logic [ROB_DEPTH-1:0][SLOT_W-1:0] pred;

  // Allocation from the registered lowest free slot
  logic [ROB_DEPTH-1:0] free_onehot;
  logic [SLOT_W-1:0] free_slot;
  logic free_any;
  logic alloc_fire;
  logic [ROB_DEPTH-1:0] alloc_onehot;

  assign rob.alloc_ready = free_any;
  assign rob.alloc_slot = ROB_IDX_W'(free_slot);
  assign alloc_fire = rob.alloc_valid && free_any;
  assign alloc_onehot = alloc_fire ? free_onehot : '0;

  // Pick among sendable slots, round-robin above the last pick
  logic [ROB_DEPTH-1:0] sendable;
  logic [ROB_DEPTH-1:0] above_last;
  logic [ROB_DEPTH-1:0] upper;
  logic [ROB_DEPTH-1:0] pick_from;
  logic [ROB_DEPTH-1:0] pick_prefix;
  logic [ROB_DEPTH-1:0] pick_onehot;
  logic [SLOT_W-1:0] pick_slot;
  logic pick_any;
  logic pick_fire;
  logic pick_enable;

  assign sendable = busy & head & ready;
  assign upper = sendable & above_last;
  assign pick_from = |upper ? upper : sendable;
  assign pick_prefix = prefix_or(pick_from);
  assign pick_onehot = pick_from & ~(pick_prefix << 1);
  assign pick_slot = encode(pick_onehot);
  assign pick_any = |sendable;
  assign pick_fire = pick_enable && pick_any;

  // Next free slot
  // The lowest free slot is found from state and the allocation alone. The slot picked in
  // this cycle replaces it only if it lies below, so the late pick_fire (it follows rready)
  // drives just the final select.
  logic [ROB_DEPTH-1:0] busy_kept;
  logic [ROB_DEPTH-1:0] free_prefix;
  logic [ROB_DEPTH-1:0] free_kept;
  logic pick_below;

  assign busy_kept = busy | alloc_onehot;
  assign free_prefix = prefix_or(~busy_kept);
  assign free_kept = ~busy_kept & ~(free_prefix << 1);
  assign pick_below = |(pick_onehot & ~free_prefix);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_onehot <= ROB_DEPTH'(1);
      free_slot <= '0;
      free_any <= 1'b1;
    end else if (pick_fire && pick_below) begin
      free_onehot <= pick_onehot;
      free_slot <= pick_slot;
      free_any <= 1'b1;
    end else begin
      free_onehot <= free_kept;
      free_slot <= encode(free_kept);
      free_any <= free_prefix[ROB_DEPTH-1];
    end
  end

  // Tail of the new slot's ID
  // A new slot waits on the current tail of its ID through pred. When that tail leaves in
  // the same cycle the new slot starts as head, and the stale tail bit is harmless because
  // the slot is no longer busy.
  logic [ROB_DEPTH-1:0] id_match;
  logic match_any;
  logic match_leaves;
  logic alloc_head;

  always_comb begin
    for (int s = 0; s < ROB_DEPTH; s++) begin
      id_match[s] = busy[s] && tail[s] && slot_id[s] == rob.alloc_id;
    end
  end

  assign match_any = |id_match;
  assign match_leaves = |(id_match & pick_onehot);
  assign alloc_head = !match_any || pick_fire && match_leaves;

  // Successor wake-up
  // A waiting slot compares its predecessor with the encoded pick, so no successor pointer
  // has to be looked up behind the pick.
  logic [ROB_DEPTH-1:0] wake;

  always_comb begin
    for (int s = 0; s < ROB_DEPTH; s++) begin
      wake[s] = busy[s] && !head[s] && pred[s] == pick_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      ready <= '0;
      head <= '0;
      tail <= '0;
      above_last <= ~ROB_DEPTH'(1);
    end else begin
      for (int s = 0; s < ROB_DEPTH; s++) begin
        if (alloc_onehot[s]) begin
          busy[s]  <= 1'b1;
          ready[s] <= rob.alloc_decerr;
          head[s]  <= alloc_head;
          tail[s]  <= 1'b1;
        end
        if (alloc_fire && id_match[s]) tail[s] <= 1'b0;
        if (pick_fire && pick_onehot[s]) begin
          busy[s] <= 1'b0;
          head[s] <= 1'b0;
        end
        if (pick_fire && wake[s]) head[s] <= 1'b1;
      end
      for (int k = 0; k < NUM_SUBCH; k++) begin
        if (line_valid[k]) ready[line_slot[k]] <= 1'b1;
      end
      if (pick_fire) above_last <= pick_prefix << 1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ROB_DEPTH; s++) begin
      if (alloc_onehot[s]) begin
        slot_id[s] <= rob.alloc_id;
        pred[s] <= encode(id_match);
      end
    end
  end

  // Descriptor RAM and one line RAM per subchannel
  desc_t alloc_desc;
  desc_t desc;
  logic [NUM_SUBCH-1:0][DATA_RAM_W-1:0] bank_word;
  logic [DATA_RAM_W-1:0] held_word;

  assign alloc_desc = '{
          id: rob.alloc_id,
          decerr: rob.alloc_decerr,
          offset: rob.alloc_offset,
          size: rob.alloc_size,
          beats: rob.alloc_beats,
          last: rob.alloc_last
      };

  vt_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(ROB_DEPTH)
  ) u_desc_ram (
      .clk  (clk),
      .we   (alloc_fire),
      .waddr(free_slot),
      .wdata(alloc_desc),
      .wbe  ('1),
      .re   (pick_fire),
      .raddr(pick_slot),
      .rdata(desc)
  );

  // We read every bank at a pick and select the output with a registered bank, so the
  // slot's bank lookup stays off the RAM address path.
  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_bank
    logic [DATA_RAM_W-1:0] line_word;

    assign line_word = {STATUS_W'(line_uncorr[k]), line_data[k]};

    vt_ram_1r1w #(
        .WIDTH(DATA_RAM_W),
        .DEPTH(ROB_DEPTH)
    ) u_line_ram (
        .clk  (clk),
        .we   (line_valid[k]),
        .waddr(line_slot[k]),
        .wdata(line_word),
        .wbe  ('1),
        .re   (pick_fire),
        .raddr(pick_slot),
        .rdata(bank_word[k])
    );
  end

  if (NUM_SUBCH > 1) begin : g_bank_select
    localparam int unsigned SELECT_W = $clog2(NUM_SUBCH);

    logic [ROB_DEPTH-1:0][SELECT_W-1:0] line_bank;
    logic [SELECT_W-1:0] held_bank;

    always_ff @(posedge clk) begin
      for (int k = 0; k < NUM_SUBCH; k++) begin
        if (line_valid[k]) line_bank[line_slot[k]] <= SELECT_W'(k);
      end
      if (pick_fire) held_bank <= line_bank[pick_slot];
    end

    assign held_word = bank_word[held_bank];
  end else begin : g_one_bank
    assign held_word = bank_word[0];
  end

  // Beats of the held line
  logic held_valid;
  logic [BEAT_W-1:0] beat;
  logic [LINE_OFFSET_W-1:0] size_mask;
  // verilator lint_off UNUSEDSIGNAL
  // Only the half-line bit selects lanes; a narrow beat's bytes already sit on their lanes.
  logic [LINE_OFFSET_W-1:0] beat_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic beat_last;
  logic beat_move;
  logic held_uncorr;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_RESP_W-1:0] beat_resp;

  assign size_mask = LINE_OFFSET_W'((1 << desc.size) - 1);
  assign beat_addr = beat == '0 ? desc.offset :
      (desc.offset & ~size_mask) + LINE_OFFSET_W'(beat << desc.size);
  assign beat_last = beat + 1'b1 >= desc.beats;
  assign beat_move = held_valid && (!rvalid || rready);
  assign pick_enable = !held_valid || (beat_move && beat_last);
  assign held_uncorr = held_word[LINE_W];
  assign beat_data = desc.decerr ? '0 : held_word[beat_addr[HALF_BIT]*AXI_DATA_W+:AXI_DATA_W];

  always_comb begin
    if (desc.decerr) beat_resp = RESP_DECERR;
    else if (held_uncorr) beat_resp = RESP_SLVERR;
    else beat_resp = RESP_OKAY;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      beat <= '0;
    end else if (pick_fire) begin
      held_valid <= 1'b1;
      beat <= '0;
    end else if (beat_move) begin
      if (beat_last) held_valid <= 1'b0;
      beat <= beat + 1'b1;
    end
  end

  // Registered R channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else if (beat_move) begin
      rvalid <= 1'b1;
    end else if (rready) begin
      rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_move) begin
      rid   <= desc.id;
      rdata <= beat_data;
      rresp <= beat_resp;
      rlast <= beat_last && desc.last;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only bit 0 of the status byte is stored.
  logic [STATUS_W-2:0] status_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign status_unused = held_word[LINE_W+1+:STATUS_W-1];

endmodule
