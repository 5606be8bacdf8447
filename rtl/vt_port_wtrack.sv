// Write tracker: one entry per outstanding AW, B responses in strict AW order.
// An entry counts the lines that are queued but not yet committed. A full line commits when
// admission takes it from the port, a partial line when its merge reports back on wcommit. The
// head entry answers once its last line has been staged and the count is back at zero. Every
// event is registered first to keep the tag match and count update in one stage of their own.
module vt_port_wtrack
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH  = 2,
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // Allocation on AW
    input  logic                aw_fire,
    input  logic [AXI_ID_W-1:0] aw_id,
    output logic [  WTAG_W-1:0] aw_tag,
    output logic                tracker_free,

    // Lines leaving the stager
    input logic              line_done,
    input logic [WTAG_W-1:0] line_tag,
    input logic              line_counted,
    input logic              line_decerr,
    input logic              line_last,

    // Full-line commits at admission
    input logic [NUM_SUBCH-1:0]            full_commit,
    input logic [NUM_SUBCH-1:0][TAG_W-1:0] full_tag,

    // Partial-line commits from the merge
    input logic [NUM_SUBCH-1:0]             merge_valid,
    input logic [NUM_SUBCH-1:0][PORT_W-1:0] merge_port,
    input logic [NUM_SUBCH-1:0][ TAG_W-1:0] merge_tag,
    input logic [NUM_SUBCH-1:0]             merge_err,

    // AXI write response
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    // Checker tap
    output logic [WTAG_W:0] writes_outstanding
);

  localparam int unsigned ENTRIES = AXI_MAX_WRITES;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned EVENTS_W = $clog2(2 * NUM_SUBCH + 1);

  logic [ENTRIES-1:0][AXI_ID_W-1:0] entry_id;
  logic [ENTRIES-1:0][COUNT_W-1:0] entry_count;
  logic [ENTRIES-1:0] entry_staged;
  logic [ENTRIES-1:0] entry_decerr;
  logic [ENTRIES-1:0] entry_slverr;

  logic [WTAG_W:0] alloc_ptr;
  logic [WTAG_W:0] head_ptr;
  logic [WTAG_W-1:0] head_index;
  logic head_ready;
  logic b_load;

  assign aw_tag = alloc_ptr[WTAG_W-1:0];
  assign head_index = head_ptr[WTAG_W-1:0];
  assign writes_outstanding = alloc_ptr - head_ptr;
  // A response waiting in the B register still counts as outstanding
  assign tracker_free = writes_outstanding + (WTAG_W + 1)'(s_axi_bvalid) < (WTAG_W + 1)'(ENTRIES);

  // Registered events
  logic event_line;
  logic [WTAG_W-1:0] event_line_tag;
  logic event_counted;
  logic event_decerr;
  logic event_last;
  logic [NUM_SUBCH-1:0] event_full;
  logic [NUM_SUBCH-1:0][WTAG_W-1:0] event_full_tag;
  logic [NUM_SUBCH-1:0] event_merge;
  logic [NUM_SUBCH-1:0][WTAG_W-1:0] event_merge_tag;
  logic [NUM_SUBCH-1:0] event_merge_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_line  <= 1'b0;
      event_full  <= '0;
      event_merge <= '0;
    end else begin
      event_line <= line_done;
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        event_full[s] <= full_commit[s] && (full_tag[s][TAG_W-1:WTAG_W] == '0);
        event_merge[s] <= merge_valid[s] && (merge_port[s] == PORT_W'(PORT_INDEX))
            && (merge_tag[s][TAG_W-1:WTAG_W] == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    event_line_tag <= line_tag;
    event_counted  <= line_counted;
    event_decerr   <= line_decerr;
    event_last     <= line_last;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      event_full_tag[s]  <= full_tag[s][WTAG_W-1:0];
      event_merge_tag[s] <= merge_tag[s][WTAG_W-1:0];
      event_merge_err[s] <= merge_err[s];
    end
  end

  // Entry updates
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic allocate;
    logic staged;
    logic counted;
    logic [EVENTS_W-1:0] commits;
    logic merge_error;

    assign allocate = aw_fire && (aw_tag == WTAG_W'(e));
    assign staged   = event_line && (event_line_tag == WTAG_W'(e));
    assign counted  = staged && event_counted;

    always_comb begin
      commits = '0;
      merge_error = 1'b0;
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        if (event_full[s] && (event_full_tag[s] == WTAG_W'(e))) begin
          commits = commits + 1'b1;
        end
        if (event_merge[s] && (event_merge_tag[s] == WTAG_W'(e))) begin
          commits = commits + 1'b1;
          merge_error = merge_error || event_merge_err[s];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_count[e]  <= '0;
        entry_staged[e] <= 1'b0;
        entry_decerr[e] <= 1'b0;
        entry_slverr[e] <= 1'b0;
      end else if (allocate) begin
        entry_count[e]  <= '0;
        entry_staged[e] <= 1'b0;
        entry_decerr[e] <= 1'b0;
        entry_slverr[e] <= 1'b0;
      end else begin
        entry_count[e] <= entry_count[e] + COUNT_W'(counted) - COUNT_W'(commits);
        if (staged && event_last) entry_staged[e] <= 1'b1;
        if (staged && event_decerr) entry_decerr[e] <= 1'b1;
        if (merge_error) entry_slverr[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (allocate) entry_id[e] <= aw_id;
    end
  end

  // Pointers
  assign head_ready = (head_ptr != alloc_ptr) && entry_staged[head_index] && (entry_count[head_index] == '0);
  assign b_load = head_ready && (!s_axi_bvalid || s_axi_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      head_ptr  <= '0;
    end else begin
      if (aw_fire) alloc_ptr <= alloc_ptr + 1'b1;
      if (b_load) head_ptr <= head_ptr + 1'b1;
    end
  end

  // Write response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
    end else if (b_load) begin
      s_axi_bvalid <= 1'b1;
    end else if (s_axi_bready) begin
      s_axi_bvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      s_axi_bid <= entry_id[head_index];
      if (entry_decerr[head_index]) begin
        s_axi_bresp <= RESP_DECERR;
      end else if (entry_slverr[head_index]) begin
        s_axi_bresp <= RESP_SLVERR;
      end else begin
        s_axi_bresp <= RESP_OKAY;
      end
    end
  end

endmodule
