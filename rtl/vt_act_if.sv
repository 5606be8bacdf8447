// ACT accounting between the scheduler, admission and the ACT governor
interface vt_act_if
  import vt_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8
);

  // ACT issued for a queued entry of this port
  logic                 act_valid;
  logic [PORT_W-1:0]    act_port;
  logic [RANK_W-1:0]    act_rank;
  logic [BG_W-1:0]      act_bg;
  logic [BA_W-1:0]      act_bank;

  // The pick register holds an ACT for a queued entry, not yet issued
  logic                 pick_act;

  // Ports whose row misses are held back
  logic [NUM_PORTS-1:0] act_hold;

  // Ports with an ACT token now or within a few cycles, whatever the turn
  logic [NUM_PORTS-1:0] act_token;

  modport sched(output act_valid, act_port, act_rank, act_bg, act_bank, pick_act, input act_hold, act_token);

  modport qos(input act_valid, act_port, act_rank, act_bg, act_bank, pick_act, output act_hold, act_token);

  modport mon(input act_valid, act_port, act_rank, act_bg, act_bank, pick_act, act_hold, act_token);

endinterface
