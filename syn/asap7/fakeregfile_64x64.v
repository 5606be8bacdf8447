// Simulation model of the ASAP7 fakeregfile_64x64 macro (pins as in its LEF and Liberty)
module fakeregfile_64x64 (
    rdata_out,
    wdata_in,
    raddr_in,
    waddr_in,
    wmask_in,
    wen_in,
    ren_in,
    wclk,
    rclk
);

  localparam WIDTH = 64;
  localparam DEPTH = 64;
  localparam ADDR_W = 6;

  output reg [WIDTH-1:0] rdata_out;
  input wire [WIDTH-1:0] wdata_in;
  input wire [ADDR_W-1:0] raddr_in;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [WIDTH-1:0] wmask_in;
  input wire wen_in;
  input wire ren_in;
  input wire wclk;
  input wire rclk;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Masked write, one bit per mask bit
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // The Liberty gives no output function for a cycle without ren_in, so we
  // model the output as held; a read on the write edge returns the old word.
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
