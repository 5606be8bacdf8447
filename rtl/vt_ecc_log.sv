// ECC error log, one set of counters and first-error records per subchannel.
// Decoded-line events are registered once, then corrected and uncorrectable
// lines are counted (saturating) and the first of each class since the last
// clear keeps its address and syndrome and pulses its interrupt. An event in
// the cycle of a clear counts as the first one after the clear.
module vt_ecc_log
  import vt_pkg::*;
  import vt_ecc_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2
) (
    input logic clk,
    input logic rst_n,

    vt_eccev_if.log ev[NUM_SUBCH],

    input  logic          [NUM_SUBCH-1:0]                  clear,
    output logic          [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ce_count,
    output logic          [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ue_count,
    output logic          [NUM_SUBCH-1:0]                  ce_valid,
    output vt_line_addr_t [NUM_SUBCH-1:0]                  ce_addr,
    output logic          [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ce_syndrome,
    output logic          [NUM_SUBCH-1:0]                  ue_valid,
    output vt_line_addr_t [NUM_SUBCH-1:0]                  ue_addr,
    output logic          [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ue_syndrome,
    output logic          [NUM_SUBCH-1:0]                  ce_irq,
    output logic          [NUM_SUBCH-1:0]                  ue_irq
);

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch

    // Event register
    logic                           ce_event_q;
    logic                           ue_event_q;
    vt_line_addr_t                  event_addr_q;
    logic          [SYNDROME_W-1:0] event_syndrome_q;
    logic                           logged;

    // MRR data carries no code
    assign logged = ev[k].valid && ev[k].kind != RDTAG_MRR;

    // The array index already names the subchannel
    // verilator lint_off UNUSEDSIGNAL
    logic unused_subch;
    assign unused_subch = ^ev[k].subch;
    // verilator lint_on UNUSEDSIGNAL

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ce_event_q <= 1'b0;
        ue_event_q <= 1'b0;
      end else begin
        ce_event_q <= logged && ev[k].status == ECC_CORRECTED;
        ue_event_q <= logged && ev[k].status == ECC_UNCORR;
      end
    end

    always_ff @(posedge clk) begin
      event_addr_q     <= ev[k].addr;
      event_syndrome_q <= ev[k].syndrome;
    end

    // Corrected lines
    logic ce_first;

    assign ce_first = ce_event_q && (clear[k] || !ce_valid[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ce_count[k] <= '0;
        ce_valid[k] <= 1'b0;
        ce_irq[k]   <= 1'b0;
      end else begin
        if (clear[k]) begin
          ce_count[k] <= ECC_COUNT_W'(ce_event_q);
        end else if (ce_event_q && ce_count[k] != '1) begin
          ce_count[k] <= ce_count[k] + 1'b1;
        end
        ce_valid[k] <= ce_first || (ce_valid[k] && !clear[k]);
        ce_irq[k]   <= ce_first;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ce_addr[k]     <= '0;
        ce_syndrome[k] <= '0;
      end else if (ce_first) begin
        ce_addr[k]     <= event_addr_q;
        ce_syndrome[k] <= event_syndrome_q;
      end else if (clear[k]) begin
        ce_addr[k]     <= '0;
        ce_syndrome[k] <= '0;
      end
    end

    // Uncorrectable lines
    logic ue_first;

    assign ue_first = ue_event_q && (clear[k] || !ue_valid[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ue_count[k] <= '0;
        ue_valid[k] <= 1'b0;
        ue_irq[k]   <= 1'b0;
      end else begin
        if (clear[k]) begin
          ue_count[k] <= ECC_COUNT_W'(ue_event_q);
        end else if (ue_event_q && ue_count[k] != '1) begin
          ue_count[k] <= ue_count[k] + 1'b1;
        end
        ue_valid[k] <= ue_first || (ue_valid[k] && !clear[k]);
        ue_irq[k]   <= ue_first;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ue_addr[k]     <= '0;
        ue_syndrome[k] <= '0;
      end else if (ue_first) begin
        ue_addr[k]     <= event_addr_q;
        ue_syndrome[k] <= event_syndrome_q;
      end else if (clear[k]) begin
        ue_addr[k]     <= '0;
        ue_syndrome[k] <= '0;
      end
    end

  end

endmodule
