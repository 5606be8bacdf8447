// Line address to subchannel, rank, bank group, bank, row and column, with the range check
module vt_port_decode
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2
) (
    input  logic          [AXI_ADDR_W-1:LINE_OFFSET_W] line,
    input  logic                                       beyond,
    input  logic                                       hash_en,
    input  logic          [           AXI_ADDR_W-1:20] capacity_mb,
    output logic          [               SUBCH_W-1:0] subch,
    output vt_line_addr_t                              addr,
    output logic                                       decerr
);

  localparam int unsigned SUBCH_BITS = $clog2(NUM_SUBCH);
  localparam int unsigned RANK_BITS = $clog2(NUM_RANKS);
  localparam int unsigned MIB_LSB = 20;

  // Field positions in the byte address
  localparam int unsigned SUBCH_LSB = LINE_OFFSET_W;
  localparam int unsigned BG_LSB = SUBCH_LSB + SUBCH_BITS;
  localparam int unsigned COL_LSB = BG_LSB + BG_W;
  localparam int unsigned BANK_LSB = COL_LSB + COL_W;
  localparam int unsigned RANK_LSB = BANK_LSB + BA_W;
  localparam int unsigned ROW_LSB = RANK_LSB + RANK_BITS;
  localparam int unsigned ZERO_LSB = ROW_LSB + ROW_W;

  logic [ BG_W-1:0] bg_raw;
  logic [ BA_W-1:0] bank_raw;
  logic [ROW_W-1:0] row;
  logic [ BG_W-1:0] bg_hash;
  logic [ BA_W-1:0] bank_hash;

  assign bg_raw = line[BG_LSB+:BG_W];
  assign bank_raw = line[BANK_LSB+:BA_W];
  assign row = line[ROW_LSB+:ROW_W];
  assign bg_hash = row[BG_W-1:0];
  assign bank_hash = row[BG_W+:BA_W];

  generate
    if (SUBCH_BITS > 0) begin : g_subch
      assign subch = SUBCH_W'(line[SUBCH_LSB+:SUBCH_BITS]);
    end else begin : g_one_subch
      assign subch = '0;
    end

    if (RANK_BITS > 0) begin : g_rank
      assign addr.rank = RANK_W'(line[RANK_LSB+:RANK_BITS]);
    end else begin : g_one_rank
      assign addr.rank = '0;
    end
  endgenerate

  assign addr.bg = hash_en ? (bg_raw ^ bg_hash) : bg_raw;
  assign addr.bank = hash_en ? (bank_raw ^ bank_hash) : bank_raw;
  assign addr.row = row;
  assign addr.col = line[COL_LSB+:COL_W];

  // Must-be-zero bits and the capacity register, checked per line
  assign decerr = beyond || (|line[AXI_ADDR_W-1:ZERO_LSB]) || (line[AXI_ADDR_W-1:MIB_LSB] >= capacity_mb);

endmodule
