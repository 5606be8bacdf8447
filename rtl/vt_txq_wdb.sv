// Write data buffer: one line per WQ entry, split over two 1R1W RAMs.
// Admission writes the new bytes with their byte-select mask into one RAM and
// read-modify-write merges write the corrected line into the other, so neither
// ever waits for the other's write port. The read-out reads both and picks each
// byte by the mask. The line for a WR issued in cycle c is read in c + WRLAT - 2
// and leaves here in c + WRLAT - 1, one encoder register ahead of the PHY.
module vt_txq_wdb
  import vt_pkg::*;
#(
    parameter  int unsigned WQ_DEPTH = 32,
    localparam int unsigned WQ_W     = $clog2(WQ_DEPTH),
    localparam int unsigned WRLAT_W  = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [WRLAT_W-1:0] wrlat,

    // admission, select set for bytes taken from the admitted data
    input logic                  adm_valid,
    input logic [      WQ_W-1:0] adm_idx,
    input logic [    LINE_W-1:0] adm_data,
    input logic [LINE_BYTES-1:0] adm_select,

    // merge
    input logic              mrg_valid,
    input logic [  WQ_W-1:0] mrg_idx,
    input logic [LINE_W-1:0] mrg_data,

    // read-out
    input  logic              wr_issue,
    input  logic [  WQ_W-1:0] wr_idx,
    output logic              ro_valid,
    output logic [  WQ_W-1:0] ro_idx,
    output logic              wdb_valid,
    output logic [LINE_W-1:0] wdb_data
);

  localparam int unsigned MIN_WRLAT = 3;
  localparam int unsigned MAX_WRLAT = 15;
  // PHY_CFG.WRLAT reset value
  localparam int unsigned WRLAT_RESET = 4;
  localparam int unsigned DELAYS = MAX_WRLAT - MIN_WRLAT + 1;
  localparam int unsigned TAP_W = $clog2(DELAYS);
  localparam int unsigned ADM_W = LINE_W + LINE_BYTES;

  // WR delay line, entry s holds the WR issued s + 1 cycles ago
  logic [DELAYS-2:0]           delay_valid_q;
  logic [DELAYS-2:0][WQ_W-1:0] delay_idx_q;
  logic [DELAYS-1:0]           line_valid;
  logic [DELAYS-1:0][WQ_W-1:0] line_idx;
  logic [ TAP_W-1:0]           tap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= line_valid[DELAYS-2:0];
    end
  end

  always_ff @(posedge clk) begin
    delay_idx_q <= line_idx[DELAYS-2:0];
  end

  assign line_valid = {delay_valid_q, wr_issue};
  assign line_idx   = {delay_idx_q, wr_idx};

  // Read-out, taken one cycle ahead. The tap is registered as well, so WRLAT
  // reaches neither the RAM address nor the releases, and a new WRLAT applies
  // one cycle after its register write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_q <= TAP_W'(WRLAT_RESET - MIN_WRLAT);
    end else begin
      tap_q <= wrlat < WRLAT_W'(MIN_WRLAT) ? '0 : TAP_W'(wrlat - WRLAT_W'(MIN_WRLAT));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_valid <= 1'b0;
    end else begin
      ro_valid <= line_valid[tap_q];
    end
  end

  always_ff @(posedge clk) begin
    ro_idx <= line_idx[tap_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdb_valid <= 1'b0;
    end else begin
      wdb_valid <= ro_valid;
    end
  end

  // Admitted bytes and their select mask
  logic [ADM_W-1:0] adm_word;

  vt_ram_1r1w #(
      .WIDTH(ADM_W),
      .DEPTH(WQ_DEPTH)
  ) u_adm_ram (
      .clk  (clk),
      .we   (adm_valid),
      .waddr(adm_idx),
      .wdata({adm_select, adm_data}),
      .wbe  ('1),
      .re   (ro_valid),
      .raddr(ro_idx),
      .rdata(adm_word)
  );

  // Corrected read lines
  logic [LINE_W-1:0] mrg_line;

  vt_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(WQ_DEPTH)
  ) u_mrg_ram (
      .clk  (clk),
      .we   (mrg_valid),
      .waddr(mrg_idx),
      .wdata(mrg_data),
      .wbe  ('1),
      .re   (ro_valid),
      .raddr(ro_idx),
      .rdata(mrg_line)
  );

  // Byte select
  logic [    LINE_W-1:0] ro_adm_line;
  logic [LINE_BYTES-1:0] ro_select;

  assign ro_adm_line = adm_word[LINE_W-1:0];
  assign ro_select   = adm_word[LINE_W+:LINE_BYTES];

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      wdb_data[8*b+:8] = ro_select[b] ? ro_adm_line[8*b+:8] : mrg_line[8*b+:8];
    end
  end

endmodule
