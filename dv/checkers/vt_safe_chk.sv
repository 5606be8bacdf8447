// Timing-safe slot engine: fixed phases, record ownership and entry bookkeeping
module vt_safe_chk
  import vt_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned RQ_DEPTH = 64,
    parameter int unsigned WQ_DEPTH = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        active,
    input logic                        winner_valid,
    input logic                        records_full,
    input logic                        launch,
    input logic                        hold_ahead,
    input logic                        sampling,
    input logic                        owner_held,
    input logic                        has_candidate,
    input logic         [RQ_DEPTH-1:0] rq_taken,
    input logic         [RQ_DEPTH-1:0] rq_valid,
    input logic         [WQ_DEPTH-1:0] wq_taken,
    input logic         [WQ_DEPTH-1:0] wq_valid,
    input vt_row_pick_t                row_pick,
    input vt_col_pick_t                col_pick,
    input vt_row_slot_t                row_cmd,
    input vt_col_slot_t                col_cmd
);

  localparam logic [PHASE_W-1:0] COL_PHASE = PHASE_W'(2);

  // A maintenance pick may take the slot from a slot ACT or column command, so
  // only commands of the engine's own kind are checked
  logic row_fixed_q;
  logic col_fixed_q;
  vt_row_cmd_e row_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_fixed_q <= 1'b0;
      col_fixed_q <= 1'b0;
      row_kind_q  <= ROW_ACT;
    end else begin
      row_fixed_q <= row_pick.valid;
      col_fixed_q <= col_pick.valid;
      row_kind_q  <= row_pick.cmd;
    end
  end

  a_idle_when_off :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !launch && !winner_valid)
  else $error("slot engine launched a slot while the mode is off");

  a_no_launch_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) hold_ahead |-> !launch)
  else $error("slot launched into a maintenance window");

  a_held_owner_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sampling && owner_held |=> !has_candidate)
  else $error("slot of an owner without an ACT token has a candidate");

  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) winner_valid |-> !records_full)
  else $error("slot record overwritten while in flight");

  a_taken_live :
  assert property (@(posedge clk) disable iff (!rst_n) ((rq_taken & ~rq_valid) == '0) && ((wq_taken & ~wq_valid) == '0))
  else $error("slot engine holds a queue entry that is gone");

  a_row_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (row_fixed_q && row_cmd.valid && row_cmd.cmd == row_kind_q) |-> row_cmd.phase == '0)
  else $error("slot row command off phase 0");

  a_col_phase :
  assert property (@(posedge clk) disable iff (!rst_n) (col_fixed_q && col_cmd.valid && col_cmd.cmd != COL_MRR) |-> col_cmd.phase == COL_PHASE)
  else $error("slot column command off phase 2");

endmodule

bind vt_sched_slot vt_safe_chk #(
    .RQ_DEPTH(RQ_DEPTH),
    .WQ_DEPTH(WQ_DEPTH)
) u_vt_safe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .active       (active),
    .winner_valid (winner_q.valid),
    .records_full (records_full),
    .launch       (launch),
    .hold_ahead   (safe.hold_ahead),
    .sampling     (launch_q1),
    .owner_held   (owner_held),
    .has_candidate(|rq_cand_q || |wq_cand_q),
    .rq_taken     (rq_taken),
    .rq_valid     (rq_valid),
    .wq_taken     (wq_taken),
    .wq_valid     (wq_valid),
    .row_pick     (row_pick),
    .col_pick     (col_pick),
    .row_cmd      (row_cmd),
    .col_cmd      (col_cmd)
);
