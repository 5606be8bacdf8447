// Timing-safe mode signals of one subchannel
interface vt_safe_if
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 8,
    parameter  int unsigned NUM_RANKS = 2,
    localparam int unsigned BANKS     = NUM_RANKS * BANKS_PER_RANK
);

  // Mode sequencer. start is the first cycle of this subchannel's frame timer.
  vt_safe_state_e                            state;
  logic                                      start;

  // Window schedule. hold_ahead says a window is open at the slot engine's
  // launch look-ahead, window_open that one is open or opens in this cycle,
  // and period_start opens each ACT-cap period.
  logic                                      hold_ahead;
  logic                                      window_open;
  logic                                      period_start;
  logic                                      window_err;

  // ACT cap reached, per port and bank
  logic           [NUM_PORTS-1:0][BANKS-1:0] capped;

  // Slot engine. busy holds entry until every row is closed and leaving until
  // the slots have nothing left to take.
  logic                                      busy;
  logic                                      slot_err;

  // ZQ runs: a REF window is open with its refreshes done, and a table run holds a rank
  logic                                      zq_window;
  logic                                      zq_busy;

  modport ctrl(
      output state, start,
      input window_open, busy, slot_err, window_err, zq_window, zq_busy
  );

  modport refm(
      input state, start, zq_busy,
      output hold_ahead, window_open, period_start, window_err, zq_window
  );

  modport sched(input state, start, hold_ahead, capped, output busy, slot_err);

  modport sched_slot(input state, start, hold_ahead, capped, output slot_err);

  modport gov(input state, period_start, output capped);

  // A subchannel's side, handed on to its refresh unit and scheduler through a local copy
  modport subch(
      input state, start, capped, zq_busy,
      output hold_ahead, window_open, period_start, window_err, zq_window, busy, slot_err
  );

  modport mon(
      input state, start, hold_ahead, window_open, period_start, window_err, capped, busy, slot_err,
      input zq_window, zq_busy
  );

endinterface
