// APB4 slave on pclk and its clock-domain crossing to the register file.
// Each access is carried by a four-phase req/ack handshake through vt_sync,
// with the payload held stable in the source domain while req is high. After
// a pclk reset the pclk side first runs a four-phase flush/flush_ack handshake,
// which ends only once the clk side has seen req low and is idle, so a dropped
// access is either finished on the clk side or never started there. An access
// whose req drops while the clk side performs it is finished without an ack.
module vt_apb_bridge
  import vt_pkg::*;
  import vt_init_pkg::*;
(
    input logic pclk,
    input logic presetn,

    input  vt_reg_addr_t                  paddr,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  vt_reg_word_t                  pwdata,
    input  logic         [APB_STRB_W-1:0] pstrb,
    output logic                          pready,
    output vt_reg_word_t                  prdata,
    output logic                          pslverr,

    input logic clk,
    input logic rst_n,

    output logic                          reg_req,
    output logic                          reg_write,
    output vt_reg_addr_t                  reg_addr,
    output vt_reg_word_t                  reg_wdata,
    output logic         [APB_STRB_W-1:0] reg_strb,
    input  logic                          reg_ack,
    input  vt_reg_word_t                  reg_rdata,
    input  logic                          reg_err
);

  // pclk side
  typedef enum logic [2:0] {
    P_FLUSH,
    P_FLUSH_END,
    P_IDLE,
    P_REQ,
    P_ACK_LOW
  } pclk_state_e;

  typedef enum logic [1:0] {
    C_IDLE,
    C_ACCESS,
    C_ACK
  } clk_state_e;

  pclk_state_e                   p_state_q;
  logic                          req_q;
  logic                          flush_q;
  logic                          ack_s;
  logic                          flush_ack_s;
  logic                          access_phase;
  logic                          pay_write_q;
  vt_reg_addr_t                  pay_addr_q;
  vt_reg_word_t                  pay_wdata_q;
  logic         [APB_STRB_W-1:0] pay_strb_q;
  clk_state_e                    c_state_q;
  logic                          req_s;
  logic                          flush_s;
  logic                          ack_q;
  logic                          flush_ack_q;
  logic                          start;
  vt_reg_word_t                  resp_rdata_q;
  logic                          resp_err_q;

  assign access_phase = psel && penable;

  always_ff @(posedge pclk) begin
    if (!presetn) begin
      p_state_q <= P_FLUSH;
      req_q     <= 1'b0;
      flush_q   <= 1'b1;
      pready    <= 1'b0;
      pslverr   <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      unique case (p_state_q)
        P_FLUSH: begin
          if (flush_ack_s) begin
            flush_q   <= 1'b0;
            p_state_q <= P_FLUSH_END;
          end
        end
        P_FLUSH_END: begin
          if (!flush_ack_s) begin
            p_state_q <= P_IDLE;
          end
        end
        P_IDLE: begin
          if (psel && !ack_s) begin
            req_q     <= 1'b1;
            p_state_q <= P_REQ;
          end
        end
        P_REQ: begin
          if (ack_s && access_phase) begin
            req_q     <= 1'b0;
            pready    <= 1'b1;
            pslverr   <= resp_err_q;
            p_state_q <= P_ACK_LOW;
          end
        end
        P_ACK_LOW: begin
          if (!ack_s) begin
            p_state_q <= P_IDLE;
          end
        end
        default: p_state_q <= P_FLUSH;
      endcase
    end
  end

  // Payload and read data are not reset, so a reset on either side never
  // changes what the other side may be sampling.
  always_ff @(posedge pclk) begin
    if (p_state_q == P_IDLE && psel && !ack_s) begin
      pay_write_q <= pwrite;
      pay_addr_q  <= paddr;
      pay_wdata_q <= pwdata;
      pay_strb_q  <= pstrb;
    end
    if (p_state_q == P_REQ && ack_s && access_phase) begin
      prdata <= resp_rdata_q;
    end
  end

  vt_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_sync_ack (
      .clk  (pclk),
      .rst_n(presetn),
      .d    ({ack_q, flush_ack_q}),
      .q    ({ack_s, flush_ack_s})
  );

  // clk side
  vt_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_sync_req (
      .clk,
      .rst_n,
      .d({req_q, flush_q}),
      .q({req_s, flush_s})
  );

  assign start = c_state_q == C_IDLE && req_s && !flush_s;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_state_q   <= C_IDLE;
      ack_q       <= 1'b0;
      flush_ack_q <= 1'b0;
      reg_req     <= 1'b0;
    end else begin
      reg_req     <= start;
      flush_ack_q <= flush_s && (flush_ack_q || (c_state_q == C_IDLE && !req_s));
      unique case (c_state_q)
        C_IDLE: begin
          if (start) begin
            c_state_q <= C_ACCESS;
          end
        end
        C_ACCESS: begin
          if (reg_ack) begin
            ack_q     <= req_s;
            c_state_q <= req_s ? C_ACK : C_IDLE;
          end
        end
        C_ACK: begin
          if (!req_s) begin
            ack_q     <= 1'b0;
            c_state_q <= C_IDLE;
          end
        end
        default: c_state_q <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      reg_write <= pay_write_q;
      reg_addr  <= pay_addr_q;
      reg_wdata <= pay_wdata_q;
      reg_strb  <= pay_strb_q;
    end
    if (c_state_q == C_ACCESS && reg_ack) begin
      resp_rdata_q <= reg_rdata;
      resp_err_q   <= reg_err;
    end
  end

endmodule
