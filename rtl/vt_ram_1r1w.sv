// One-write one-read RAM with byte enables and a synchronous, held read port.
// Under VT_ASAP7 an array over the synthesis memory limit is built from
// fakeregfile_64x64 tiles (64 words by 64 bits, 1R1W, bit write mask);
// smaller arrays and every other build use the behavioral array.
module vt_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned BE_W   = (WIDTH + 7) / 8,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [  BE_W-1:0] wbe,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned PAD_W = BE_W * BYTE_W;

  logic [PAD_W-1:0] wdata_pad;

  assign wdata_pad = PAD_W'(wdata);

`ifdef VT_ASAP7
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam bit USE_MACRO = WIDTH * DEPTH > MAX_FLOP_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [PAD_W-1:0] mem[DEPTH];
    logic [PAD_W-1:0] rdata_pad;

    always_ff @(posedge clk) begin
      if (we) begin
        for (int b = 0; b < BE_W; b++) begin
          if (wbe[b]) mem[waddr][b*BYTE_W+:BYTE_W] <= wdata_pad[b*BYTE_W+:BYTE_W];
        end
      end
      if (re) rdata_pad <= mem[raddr];
    end

    // verilator lint_off UNUSEDSIGNAL
    // Padding above WIDTH is written but never read back.
    logic [PAD_W-1:0] rdata_unused;
    // verilator lint_on UNUSEDSIGNAL
    assign rdata_unused = rdata_pad;
    assign rdata = rdata_pad[WIDTH-1:0];

  end else begin : g_macro
    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_DEPTH = 64;
    localparam int unsigned TILE_ADDR_W = 6;
    localparam int unsigned COL_TILES = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROW_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_SEL_W = ROW_TILES > 1 ? $clog2(ROW_TILES) : 1;
    localparam int unsigned FULL_W = COL_TILES * TILE_W;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_SEL_W;

    logic [FULL_ADDR_W-1:0] waddr_full;
    logic [FULL_ADDR_W-1:0] raddr_full;
    logic [FULL_W-1:0] wdata_full;
    logic [FULL_W-1:0] wmask_full;
    logic [ROW_SEL_W-1:0] wrow;
    logic [ROW_SEL_W-1:0] rrow;
    logic [ROW_SEL_W-1:0] rrow_q;
    logic [FULL_W-1:0] row_rdata[ROW_TILES];
    logic [PAD_W-1:0] wmask;

    // Byte enables to the bit mask
    always_comb begin
      for (int b = 0; b < BE_W; b++) begin
        wmask[b*BYTE_W+:BYTE_W] = {BYTE_W{wbe[b]}};
      end
    end

    assign waddr_full = FULL_ADDR_W'(waddr);
    assign raddr_full = FULL_ADDR_W'(raddr);
    assign wdata_full = FULL_W'(wdata_pad);
    assign wmask_full = FULL_W'(wmask);
    assign wrow = waddr_full[TILE_ADDR_W+:ROW_SEL_W];
    assign rrow = raddr_full[TILE_ADDR_W+:ROW_SEL_W];

    // Row select follows the last read, so the held output stays put
    always_ff @(posedge clk) begin
      if (re) rrow_q <= rrow;
    end

    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && wrow == ROW_SEL_W'(row);
      assign row_re = re && rrow == ROW_SEL_W'(row);

      for (genvar col = 0; col < COL_TILES; col++) begin : g_col
        fakeregfile_64x64 u_tile (
            .rdata_out(row_rdata[row][col*TILE_W+:TILE_W]),
            .wdata_in (wdata_full[col*TILE_W+:TILE_W]),
            .raddr_in (raddr_full[TILE_ADDR_W-1:0]),
            .waddr_in (waddr_full[TILE_ADDR_W-1:0]),
            .wmask_in (wmask_full[col*TILE_W+:TILE_W]),
            .wen_in   (row_we),
            .ren_in   (row_re),
            .wclk     (clk),
            .rclk     (clk)
        );
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // Tile columns above WIDTH are never written with a set mask bit.
    logic [FULL_W-1:0] rdata_full;
    // verilator lint_on UNUSEDSIGNAL
    assign rdata_full = row_rdata[rrow_q];
    assign rdata = rdata_full[WIDTH-1:0];
  end

endmodule
