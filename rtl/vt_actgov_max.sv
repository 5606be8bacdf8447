// Measured Max of one subchannel: ACTs driven per rank and per bank between the
// alert at the device and each rank's first RFM, worst case since the last clear.
// The device drove ALERT_n ALERT_LAT cycles before we see it, so every row command
// passes a fixed delay line first. The alert marks the entry of the cycle in which
// the device drove it, and the counters work on the delayed stream, so the ACTs
// of the input latency are counted like any other.
module vt_actgov_max
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_RANKS = 2,
    parameter  int unsigned MAX_W     = 8,
    localparam int unsigned LAT_W     = 4
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic         [    LAT_W-1:0]            alert_lat,
    // verilator lint_off UNUSEDSIGNAL
    // Row address and phase are not needed
    input  vt_row_slot_t                            row_issued,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    abo_event,
    input  logic                                    clear,
    output logic         [NUM_RANKS-1:0][MAX_W-1:0] max_rank,
    output logic         [NUM_RANKS-1:0][MAX_W-1:0] max_bank
);

  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);
  // abo_event comes the cycle after the alert is seen, so the entry of the device's
  // cycle is at most 2^LAT_W deep
  localparam int unsigned DEPTH = (1 << LAT_W) + 1;

  typedef struct packed {
    logic                  start;
    logic                  act;
    logic                  rfm;
    logic [BANK_IDX_W-1:0] bank;
  } vt_delayed_t;

  function automatic logic [RANK_W-1:0] rank_of(logic [BANK_IDX_W-1:0] bank);
    return (NUM_RANKS > 1) ? RANK_W'(bank >> BANK_W) : '0;
  endfunction

  function automatic logic [MAX_W-1:0] bump(logic [MAX_W-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic [MAX_W-1:0] larger(logic [MAX_W-1:0] a, logic [MAX_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Delay line, entry i holding the row command of i + 1 cycles ago
  vt_delayed_t [DEPTH-1:0] line;
  vt_delayed_t             issued;
  vt_delayed_t             out;

  always_comb begin
    issued      = '0;
    issued.act  = row_issued.valid && row_issued.cmd == ROW_ACT;
    issued.rfm  = row_issued.valid && row_issued.cmd == ROW_RFMAB;
    issued.bank = BANK_IDX_W'({row_issued.rank, row_issued.bg, row_issued.bank});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line <= '0;
    end else begin
      line <= {line[DEPTH-2:0], issued};
      if (abo_event) begin
        for (int unsigned i = 0; i < DEPTH - 1; i++) begin
          if (LAT_W'(i) == alert_lat) line[i+1].start <= 1'b1;
        end
      end
    end
  end

  assign out = line[DEPTH-1];

  // Window counters, reset at every marked entry
  logic [NUM_RANKS-1:0]            open;
  logic [NUM_RANKS-1:0][MAX_W-1:0] rank_count;
  logic [NUM_RANKS-1:0][MAX_W-1:0] bank_peak;
  logic [    BANKS-1:0][MAX_W-1:0] bank_count;
  logic [   RANK_W-1:0]            out_rank;
  logic [    MAX_W-1:0]            out_bank_count;
  logic [    MAX_W-1:0]            out_rank_count;
  logic [    MAX_W-1:0]            out_bank_peak;
  logic                            out_open;

  assign out_rank       = rank_of(out.bank);
  assign out_open       = out.start || open[out_rank];
  assign out_bank_count = out.start ? '0 : bank_count[out.bank];
  assign out_rank_count = out.start ? '0 : rank_count[out_rank];
  assign out_bank_peak  = out.start ? '0 : bank_peak[out_rank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open       <= '0;
      rank_count <= '0;
      bank_peak  <= '0;
      bank_count <= '0;
    end else begin
      if (out.start) begin
        open       <= '1;
        rank_count <= '0;
        bank_peak  <= '0;
        bank_count <= '0;
      end
      if (out.act && out_open) begin
        bank_count[out.bank] <= bump(out_bank_count);
        rank_count[out_rank] <= bump(out_rank_count);
        bank_peak[out_rank]  <= larger(out_bank_peak, bump(out_bank_count));
      end
      if (out.rfm && out_open) open[out_rank] <= 1'b0;
    end
  end

  // A rank's window closes at its first RFM. A clear in that cycle keeps the new figure.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_rank <= '0;
      max_bank <= '0;
    end else begin
      if (clear) begin
        max_rank <= '0;
        max_bank <= '0;
      end
      if (out.rfm && out_open) begin
        max_rank[out_rank] <= clear ? out_rank_count : larger(max_rank[out_rank], out_rank_count);
        max_bank[out_rank] <= clear ? out_bank_peak : larger(max_bank[out_rank], out_bank_peak);
      end
    end
  end

endmodule
