// Read-return checks: AXI R rules per port and credit accounting per read queue

// R channel of one reorder buffer
module vt_rdret_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned ROB_DEPTH = 64,
    localparam int unsigned SLOT_W = $clog2(ROB_DEPTH),
    localparam int unsigned BEAT_W = LINE_OFFSET_W + 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              alloc_fire,
    input logic [    SLOT_W-1:0]             alloc_slot,
    input logic [ ROB_DEPTH-1:0]             free_onehot,
    input logic                              free_any,
    input logic [  AXI_ID_W-1:0]             alloc_id,
    input logic [    BEAT_W-1:0]             alloc_beats,
    input logic                              alloc_last,
    input logic                              pick_fire,
    input logic [    SLOT_W-1:0]             pick_slot,
    input logic [ ROB_DEPTH-1:0]             pick_onehot,
    input logic [ ROB_DEPTH-1:0]             id_match,
    input logic [ ROB_DEPTH-1:0]             wake,
    input logic [ ROB_DEPTH-1:0]             sendable,
    input logic [ NUM_SUBCH-1:0]             line_valid,
    input logic [ NUM_SUBCH-1:0][SLOT_W-1:0] line_slot,
    input logic [ ROB_DEPTH-1:0]             busy,
    input logic [ ROB_DEPTH-1:0]             ready,
    input logic [  AXI_ID_W-1:0]             rid,
    input logic [AXI_DATA_W-1:0]             rdata,
    input logic [AXI_RESP_W-1:0]             rresp,
    input logic                              rlast,
    input logic                              rvalid,
    input logic                              rready
);

  localparam int unsigned LINES_IN_FLIGHT = 4;
  localparam int unsigned FLIGHT_W = $clog2(LINES_IN_FLIGHT);

  // Payload held while stalled
  logic stalled;
  logic [AXI_ID_W+AXI_DATA_W+AXI_RESP_W:0] payload;
  logic [AXI_ID_W+AXI_DATA_W+AXI_RESP_W:0] payload_stalled;

  assign payload = {rid, rdata, rresp, rlast};

  always_ff @(posedge clk) begin
    stalled <= rst_n && rvalid && !rready;
    payload_stalled <= payload;
  end

  payload_held :
  assert property (@(posedge clk) !rst_n || !stalled || rvalid && payload == payload_stalled);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));
`endif

  // A line lands in an allocated slot that has no line yet, and no other line of the cycle
  // goes to the same slot
  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_line
    assert property (@(posedge clk) !rst_n || !line_valid[k] ||
                     busy[line_slot[k]] && !ready[line_slot[k]]);

    for (genvar j = 0; j < k; j++) begin : g_pair
      assert property (@(posedge clk) !rst_n || !line_valid[k] || !line_valid[j] ||
                       line_slot[k] != line_slot[j]);
    end
  end
  assert property (@(posedge clk) !rst_n || !alloc_fire || !busy[alloc_slot]);

  // The registered free slot is the lowest slot not busy
  logic [ROB_DEPTH-1:0] lowest_free;
  logic any_free;

  always_comb begin
    lowest_free = '0;
    any_free = 1'b0;
    for (int s = 0; s < ROB_DEPTH; s++) begin
      if (!busy[s] && !any_free) begin
        lowest_free[s] = 1'b1;
        any_free = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || free_any == any_free);
  assert property (@(posedge clk) !rst_n || !free_any ||
                   free_onehot == lowest_free && free_onehot[alloc_slot]);

  // One tail per ID, one pick, and at most one successor woken by it. Yosys
  // reads no $onehot, so we clear the lowest set bit instead.
  assert property (@(posedge clk) !rst_n || (id_match & (id_match - 1'b1)) == '0);
  assert property (@(posedge clk) !rst_n || !pick_fire || pick_onehot[pick_slot] &&
                   (pick_onehot & (pick_onehot - 1'b1)) == '0);
  assert property (@(posedge clk) !rst_n || !pick_fire || (wake & (wake - 1'b1)) == '0);
  assert property (@(posedge clk) !rst_n || !pick_fire || busy[pick_slot] && ready[pick_slot]);

  // Round-robin: the pick is the first sendable slot after the previous pick
  logic [SLOT_W-1:0] last_pick;
  logic [SLOT_W-1:0] next_in_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) last_pick <= '0;
    else if (pick_fire) last_pick <= pick_slot;
  end

  always_comb begin
    logic found;
    found = 1'b0;
    next_in_turn = last_pick;
    for (int step = 1; step <= ROB_DEPTH; step++) begin
      int unsigned slot;
      slot = (int'(last_pick) + step) % ROB_DEPTH;
      if (!found && sendable[slot]) begin
        found = 1'b1;
        next_in_turn = SLOT_W'(slot);
      end
    end
  end

  assert property (@(posedge clk) !rst_n || !pick_fire || pick_slot == next_in_turn);

  // Shadow descriptors by slot, and the picked lines still being sent
  logic [ROB_DEPTH-1:0][BEAT_W-1:0] shadow_beats;
  logic [ROB_DEPTH-1:0] shadow_last;
  logic [ROB_DEPTH-1:0][AXI_ID_W-1:0] shadow_id;
  logic [LINES_IN_FLIGHT-1:0][BEAT_W-1:0] flight_beats;
  logic [LINES_IN_FLIGHT-1:0] flight_last;
  logic [LINES_IN_FLIGHT-1:0][AXI_ID_W-1:0] flight_id;
  logic [FLIGHT_W-1:0] flight_head;
  logic [FLIGHT_W-1:0] flight_tail;
  logic [FLIGHT_W:0] flight_count;
  logic [BEAT_W-1:0] sent;
  logic handshake;
  logic line_end;

  assign handshake = rvalid && rready;
  assign line_end  = handshake && sent + 1'b1 >= flight_beats[flight_head];

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      shadow_beats[alloc_slot] <= alloc_beats;
      shadow_last[alloc_slot]  <= alloc_last;
      shadow_id[alloc_slot]    <= alloc_id;
    end
    if (pick_fire) begin
      flight_beats[flight_tail] <= shadow_beats[pick_slot];
      flight_last[flight_tail]  <= shadow_last[pick_slot];
      flight_id[flight_tail]    <= shadow_id[pick_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_head <= '0;
      flight_tail <= '0;
      flight_count <= '0;
      sent <= '0;
    end else begin
      if (pick_fire) flight_tail <= flight_tail + 1'b1;
      if (line_end) flight_head <= flight_head + 1'b1;
      flight_count <= flight_count + (FLIGHT_W + 1)'(pick_fire) - (FLIGHT_W + 1)'(line_end);
      if (line_end) sent <= '0;
      else if (handshake) sent <= sent + 1'b1;
    end
  end

  // Per-ID order. A slot waits from its allocation to its pick, and ahead[s]
  // holds the slots of its ID that were waiting when s was allocated. A
  // slot may be picked once per allocation, and only after every slot ahead.
  logic [ROB_DEPTH-1:0] waiting;
  logic [ROB_DEPTH-1:0][ROB_DEPTH-1:0] ahead;
  logic [ROB_DEPTH-1:0] same_id;
  logic [ROB_DEPTH-1:0] picked;

  always_comb begin
    for (int s = 0; s < ROB_DEPTH; s++) begin
      same_id[s] = waiting[s] && shadow_id[s] == alloc_id;
      picked[s]  = pick_fire && pick_slot == SLOT_W'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      for (int s = 0; s < ROB_DEPTH; s++) ahead[s] <= '0;
    end else begin
      for (int s = 0; s < ROB_DEPTH; s++) begin
        if (alloc_fire && alloc_slot == SLOT_W'(s)) begin
          waiting[s] <= 1'b1;
          ahead[s]   <= same_id & ~picked;
        end else begin
          if (picked[s]) waiting[s] <= 1'b0;
          ahead[s] <= ahead[s] & ~picked;
        end
      end
    end
  end

`ifdef FORMAL
  f_alloc_free :
  assert property (@(posedge clk) !rst_n || !alloc_fire || !waiting[alloc_slot]);
  f_pick_once :
  assert property (@(posedge clk) !rst_n || !pick_fire || waiting[pick_slot]);
  f_pick_in_order :
  assert property (@(posedge clk) !rst_n || !pick_fire || ahead[pick_slot] == '0);
`else
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !waiting[alloc_slot])
  else $error("slot %0d allocated while its line is unsent", alloc_slot);
  a_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> waiting[pick_slot])
  else $error("slot %0d sent without an allocation", pick_slot);
  a_pick_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> ahead[pick_slot] == '0)
  else $error("slot %0d sent before an older line of its ID", pick_slot);
`endif

  // Beats follow the descriptor of the oldest line in flight
  assert property (@(posedge clk) !rst_n || !handshake || flight_count != '0);
  assert property (@(posedge clk) !rst_n || flight_count <= (FLIGHT_W + 1)'(LINES_IN_FLIGHT));
  assert property (@(posedge clk) !rst_n || !handshake || rid == flight_id[flight_head]);
  assert property (@(posedge clk) !rst_n || !handshake ||
                   rlast == (line_end && flight_last[flight_head]));

endmodule

// Credits and ring pointers of one read queue
// verilator lint_off DECLFILENAME
// Both read-return checkers live in one file, next to their binds.
module vt_rdret_rdq_chk
  import vt_pkg::*;
#(
    localparam int unsigned PTR_W = $clog2(RDQ_DEPTH) + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic             arrive,
    input logic             head_exit,
    input logic             credit_return,
    input logic [PTR_W-1:0] issue_ptr,
    input logic [PTR_W-1:0] arrive_ptr,
    input logic [PTR_W-1:0] exit_ptr
);

  logic [PTR_W-1:0] issued;
  logic [PTR_W-1:0] arrived;

  assign issued  = issue_ptr - exit_ptr;
  assign arrived = arrive_ptr - exit_ptr;

  // Credits held by the scheduler stay between zero and the queue depth
  assert property (@(posedge clk) !rst_n || issued <= PTR_W'(RDQ_DEPTH));
  assert property (@(posedge clk) !rst_n || arrived <= issued);

  // No push beyond the depth, no line without a tag, no exit without a line
  assert property (@(posedge clk) !rst_n || !push || issued < PTR_W'(RDQ_DEPTH) || head_exit);
  assert property (@(posedge clk) !rst_n || !arrive || issue_ptr != arrive_ptr);
  assert property (@(posedge clk) !rst_n || !head_exit || arrived != '0);
  assert property (@(posedge clk) !rst_n || credit_return == head_exit);

endmodule
// verilator lint_on DECLFILENAME

bind vt_rdret_rob vt_rdret_chk #(
    .NUM_SUBCH(NUM_SUBCH),
    .ROB_DEPTH(ROB_DEPTH)
) u_rdret_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_fire (alloc_fire),
    .alloc_slot (free_slot),
    .free_onehot(free_onehot),
    .free_any   (free_any),
    .alloc_id   (rob.alloc_id),
    .alloc_beats(rob.alloc_beats),
    .alloc_last (rob.alloc_last),
    .pick_fire  (pick_fire),
    .pick_slot  (pick_slot),
    .pick_onehot(pick_onehot),
    .id_match   (id_match),
    .wake       (wake),
    .sendable   (sendable),
    .line_valid (line_valid),
    .line_slot  (line_slot),
    .busy       (busy),
    .ready      (ready),
    .rid        (rid),
    .rdata      (rdata),
    .rresp      (rresp),
    .rlast      (rlast),
    .rvalid     (rvalid),
    .rready     (rready)
);

bind vt_rdret_rdq vt_rdret_rdq_chk u_rdq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (rdtag.push),
    .arrive       (rdline.valid),
    .head_exit    (head_exit),
    .credit_return(rdtag.credit_return),
    .issue_ptr    (issue_ptr),
    .arrive_ptr   (arrive_ptr),
    .exit_ptr     (exit_ptr)
);
