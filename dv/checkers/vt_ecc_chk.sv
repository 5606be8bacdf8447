// Latency and grading checks on the ECC encoder and decoder
module vt_ecc_enc_chk
  import vt_pkg::*;
  import vt_ecc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  out_valid,
    input logic [ECC_LANE_W-1:0] out_ecc
);

  logic [ECC_LANE_W-1:0] odd_lanes;

  always_comb begin
    odd_lanes = '0;
    for (int unsigned k = 0; k < CODEWORDS; k++) begin
      odd_lanes[k*CODEWORD_LANE_W+ECC_LANE_BYTE_W+:ECC_LANE_BYTE_W] = '1;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == $past(in_valid));

  a_odd_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_ecc & odd_lanes) == '0);

endmodule

module vt_ecc_dec_chk
  import vt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rd_valid,
    input logic                            line_valid,
    input vt_ecc_status_e                  line_status,
    input logic           [SYNDROME_W-1:0] line_syndrome
);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid == $past(rd_valid, 2));

  a_clean_iff_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid |-> (line_status == ECC_CLEAN) == (line_syndrome == '0));

  a_known_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_valid |-> line_status inside {ECC_CLEAN, ECC_CORRECTED, ECC_UNCORR});

endmodule

bind vt_ecc_enc vt_ecc_enc_chk u_vt_ecc_enc_chk (
    .clk,
    .rst_n,
    .in_valid,
    .out_valid,
    .out_ecc
);

bind vt_ecc_dec vt_ecc_dec_chk u_vt_ecc_dec_chk (
    .clk,
    .rst_n,
    .rd_valid,
    .line_valid   (line.valid),
    .line_status  (line.status),
    .line_syndrome(line.syndrome)
);

// Patrol scrubber: its own count of reads out, and requests only inside the capacity
module vt_ecc_scrub_chk
  import vt_pkg::*;
#(
    parameter int unsigned WQ_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic done,
    input logic beyond_q,
    input logic decoded_q
);

  localparam int unsigned OUTSTANDING_MAX = WQ_DEPTH / 4;

  int unsigned outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + 32'(req_valid && req_ready) - 32'(done);
    end
  end

  a_done_with_read_out :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> outstanding != 0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_MAX);

  a_request_inside_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> decoded_q && !beyond_q);

endmodule

bind vt_ecc_scrub vt_ecc_scrub_chk #(
    .WQ_DEPTH(WQ_DEPTH)
) u_vt_ecc_scrub_chk (
    .clk,
    .rst_n,
    .req_valid,
    .req_ready,
    .done,
    .beyond_q,
    .decoded_q
);
