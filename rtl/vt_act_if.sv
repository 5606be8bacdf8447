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

  // Ports whose row misses are held back
  logic [NUM_PORTS-1:0] act_hold;

  modport sched(output act_valid, act_port, act_rank, act_bg, act_bank, input act_hold);

  modport qos(input act_valid, act_port, act_rank, act_bg, act_bank, output act_hold);

  modport mon(input act_valid, act_port, act_rank, act_bg, act_bank, act_hold);

endinterface
