// APB protocol and clock-crossing handshake checks on the register bridge
module vt_init_chk
  import vt_init_pkg::*;
#(
    parameter int unsigned MAX_WAIT = 4096
) (
    input logic pclk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic req_q,
    input logic flush_q,
    input logic ack_s,
    input logic flush_ack_s,
    input logic pay_write_q,
    input vt_reg_addr_t pay_addr_q,
    input vt_reg_word_t pay_wdata_q,
    input logic [APB_STRB_W-1:0] pay_strb_q,

    input logic clk,
    input logic rst_n,
    input logic req_s,
    input logic flush_s,
    input logic ack_q,
    input logic flush_ack_q,
    input logic reg_req
);

  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 1);

  // Armed once each domain has been seen in reset. The checker starts from
  // random state, so nothing is checked before that.
  logic p_armed = 1'b0;
  logic c_armed = 1'b0;

  always_ff @(posedge pclk) if (!presetn) p_armed <= 1'b1;
  always_ff @(posedge clk) if (!rst_n) c_armed <= 1'b1;

  // APB: PREADY and PSLVERR only in the access phase
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) pslverr |-> pready);

  // APB: no access waits forever
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge pclk) begin
    if (!presetn || !(psel && penable) || pready) begin
      wait_q <= '0;
    end else if (wait_q != WAIT_W'(MAX_WAIT)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  a_no_stuck_access :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) wait_q < WAIT_W'(MAX_WAIT));

  // Four-phase request, pclk side
  a_req_rise :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) $rose(
      req_q
  ) |-> $past(
      !ack_s && !flush_q
  ));

  a_req_fall :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) $fell(req_q) |-> $past(ack_s));

  a_payload_stable :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) req_q && $past(
      req_q
  ) |-> $stable(
      {pay_write_q, pay_addr_q, pay_wdata_q, pay_strb_q}
  ));

  a_flush_only_from_reset :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) !$rose(flush_q));

  a_flush_fall :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) $fell(flush_q) |-> $past(flush_ack_s));

  a_no_req_in_flush :
  assert property (@(posedge pclk) disable iff (!presetn || !p_armed) !(req_q && flush_q));

  // Four-phase acknowledge, clk side. A request that drops while the clk side
  // performs it is finished without an ack.
  a_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !c_armed) $rose(ack_q) |-> $past(req_s));

  a_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !c_armed) $fell(ack_q) |-> $past(!req_s));

  a_flush_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !c_armed) $rose(
      flush_ack_q
  ) |-> $past(
      flush_s && !req_s && !ack_q
  ));

  a_flush_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !c_armed) $fell(flush_ack_q) |-> $past(!flush_s));

  a_access_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n || !c_armed) reg_req |-> $past(req_s && !flush_s));

endmodule

bind vt_apb_bridge vt_init_chk u_vt_init_chk (
    .pclk,
    .presetn,
    .psel,
    .penable,
    .pready,
    .pslverr,
    .req_q,
    .flush_q,
    .ack_s,
    .flush_ack_s,
    .pay_write_q,
    .pay_addr_q,
    .pay_wdata_q,
    .pay_strb_q,
    .clk,
    .rst_n,
    .req_s,
    .flush_s,
    .ack_q,
    .flush_ack_q,
    .reg_req
);
