// Reset synchronizer: asynchronous assert, two-stage synchronous release
//
// This is the only flop in the design with an asynchronous reset. Every other
// unit takes rst_n_out and uses it synchronously. A PDK reset synchronizer
// cell replaces this wrapper.
module vt_sync_reset (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] release_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = release_q[STAGES-1];

endmodule
