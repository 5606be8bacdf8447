// Power-state requests of vt_pwr
module vt_pwr_chk
  import vt_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alert_n,
    input logic                          abo_active,
    input vt_maint_req_t                 pwr_req,
    input vt_row_slot_t                  row_issued,
    input logic                          commit_hold,
    input logic          [NUM_RANKS-1:0] rank_closed,
    input logic          [NUM_RANKS-1:0] tbl_close,
    input logic          [NUM_RANKS-1:0] pd_state,
    input logic          [NUM_RANKS-1:0] sr_state
);

  logic entry;
  logic sre;
  logic sre_closed;
  logic entry_claimed;

  assign entry = pwr_req.valid && (pwr_req.row_cmd == ROW_PDE || pwr_req.row_cmd == ROW_SRE);
  assign sre   = pwr_req.valid && pwr_req.row_cmd == ROW_SRE;
  always_comb begin
    sre_closed = 1'b0;
    entry_claimed = 1'b0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (pwr_req.rank == RANK_W'(r)) begin
        sre_closed = rank_closed[r];
        entry_claimed = tbl_close[r];
      end
    end
  end

  a_no_entry_in_alert :
  assert property (@(posedge clk) disable iff (!rst_n) entry |-> alert_n && !abo_active)
  else $error("power-state entry requested during an alert");

  a_sre_closed :
  assert property (@(posedge clk) disable iff (!rst_n) sre |-> sre_closed)
  else $error("SRE requested for a rank with open banks");

  a_no_entry_when_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) entry |-> !entry_claimed)
  else $error("PDE or SRE requested for a rank that a table run or commit claims");

  a_no_sre_srx_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_req.valid && pwr_req.row_cmd inside {ROW_SRE, ROW_SRX} |-> !commit_hold)
  else $error("SRE or SRX requested during a timing commit");

  // The state follows every issued entry and exit, a withdrawn request's included.
  // The issued command is registered here, because sampling the bench-driven slot
  // with |=> checked the state one cycle early in Verilator.
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    logic issued;
    logic pde_q;
    logic sre_q;
    logic exit_q;

    assign issued = row_issued.valid && row_issued.rank == RANK_W'(r);

    always_ff @(posedge clk) begin
      pde_q  <= rst_n && issued && row_issued.cmd == ROW_PDE;
      sre_q  <= rst_n && issued && row_issued.cmd == ROW_SRE;
      exit_q <= rst_n && issued && row_issued.cmd inside {ROW_PDX, ROW_SRX};
    end

    a_pde_enters :
    assert property (@(posedge clk) disable iff (!rst_n) pde_q |-> pd_state[r]);

    a_sre_enters :
    assert property (@(posedge clk) disable iff (!rst_n) sre_q |-> sr_state[r]);

    a_exit_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) exit_q |-> !pd_state[r] && !sr_state[r]);
  end

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) (pd_state & sr_state) == '0)
  else $error("rank both in power-down and self-refresh");

endmodule

bind vt_pwr vt_pwr_chk #(
    .NUM_RANKS(NUM_RANKS)
) u_vt_pwr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alert_n    (alert_n),
    .abo_active (abo_active),
    .pwr_req    (maint.pwr_req),
    .row_issued (maint.row_issued),
    .commit_hold(maint.commit_hold),
    .rank_closed(maint.rank_closed),
    .tbl_close  (maint.tbl_close),
    .pd_state   (pd_state),
    .sr_state   (sr_state)
);
