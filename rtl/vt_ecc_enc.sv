// SEC-DED encoder for one line on its way to the PHY
module vt_ecc_enc
  import vt_pkg::*;
  import vt_ecc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [    LINE_W-1:0] in_data,
    output logic                  out_valid,
    output logic [    LINE_W-1:0] out_data,
    output logic [ECC_LANE_W-1:0] out_ecc
);

  logic [ECC_LANE_W-1:0] lanes;

  // Odd-beat lane bytes stay zero
  always_comb begin
    lanes = '0;
    for (int unsigned k = 0; k < CODEWORDS; k++) begin
      lanes[k*CODEWORD_LANE_W+:CODEWORD_CHECK_W] =
          hsiao_check(in_data[k*CODEWORD_DATA_W+:CODEWORD_DATA_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= in_data;
    out_ecc  <= lanes;
  end

endmodule
