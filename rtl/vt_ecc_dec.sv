// SEC-DED decoder on the read return path, two stages.
// The first stage forms the eight codeword syndromes, the second matches each
// syndrome against the code columns, flips the failing data bit and grades the
// line. Odd-beat lane bytes are never looked at.
module vt_ecc_dec
  import vt_pkg::*;
  import vt_ecc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rd_valid,
    input logic [    LINE_W-1:0] rd_data,
    input logic [ECC_LANE_W-1:0] rd_ecc,

    vt_rdline_if.ecc line
);

  typedef logic [CODEWORD_CHECK_W-1:0] syndrome_t;

  // Stage 1: syndromes
  logic                      synd_valid_q;
  logic      [   LINE_W-1:0] synd_data_q;
  syndrome_t [CODEWORDS-1:0] syndrome_q;
  syndrome_t [CODEWORDS-1:0] syndrome;

  always_comb begin
    for (int unsigned k = 0; k < CODEWORDS; k++) begin
      syndrome[k] = rd_ecc[k*CODEWORD_LANE_W+:CODEWORD_CHECK_W] ^
          hsiao_check(rd_data[k*CODEWORD_DATA_W+:CODEWORD_DATA_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      synd_valid_q <= 1'b0;
    end else begin
      synd_valid_q <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    synd_data_q <= rd_data;
    syndrome_q  <= syndrome;
  end

  // Stage 2: correction and grading
  logic           [   LINE_W-1:0] flip;
  vt_ecc_status_e [CODEWORDS-1:0] word_status;
  vt_ecc_status_e                 status;

  always_comb begin
    flip = '0;
    for (int unsigned k = 0; k < CODEWORDS; k++) begin
      logic column_hit;
      column_hit = 1'b0;
      for (int unsigned i = 0; i < CODEWORD_DATA_W; i++) begin
        flip[k*CODEWORD_DATA_W+i] = syndrome_q[k] == HSIAO_COLUMNS[i];
        column_hit |= flip[k*CODEWORD_DATA_W+i];
      end
      for (int unsigned j = 0; j < CODEWORD_CHECK_W; j++) begin
        column_hit |= syndrome_q[k] == syndrome_t'(1 << j);
      end
      if (syndrome_q[k] == '0) begin
        word_status[k] = ECC_CLEAN;
      end else if (column_hit) begin
        word_status[k] = ECC_CORRECTED;
      end else begin
        word_status[k] = ECC_UNCORR;
      end
    end
  end

  always_comb begin
    status = ECC_CLEAN;
    for (int unsigned k = 0; k < CODEWORDS; k++) begin
      if (word_status[k] == ECC_UNCORR) begin
        status = ECC_UNCORR;
      end else if (word_status[k] == ECC_CORRECTED && status == ECC_CLEAN) begin
        status = ECC_CORRECTED;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line.valid <= 1'b0;
    end else begin
      line.valid <= synd_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    line.data     <= synd_data_q ^ flip;
    line.mrr_data <= synd_data_q[MR_DATA_W-1:0];
    line.status   <= status;
    line.syndrome <= syndrome_q;
  end

endmodule
