// Scheduler pick types and helpers
package vt_sched_pkg;
  import vt_pkg::*;

  typedef enum logic {
    MODE_READ  = 1'b0,
    MODE_DRAIN = 1'b1
  } vt_bus_mode_e;

  // Where a picked command comes from
  typedef enum logic [1:0] {
    SRC_QUEUE = 2'd0,
    SRC_MAINT = 2'd1,
    SRC_CLOSE = 2'd2,
    SRC_IDLE  = 2'd3
  } vt_pick_src_e;

  localparam int unsigned IDX_W = RQ_IDX_W;

  // SCHED_CFG.RANK_SWITCH after reset
  localparam logic [4:0] RANK_SWITCH_RESET = 5'd16;

  typedef struct packed {
    logic              valid;
    vt_pick_src_e      src;
    logic              from_wq;
    logic [IDX_W-1:0]  idx;
    vt_row_cmd_e       cmd;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   bank;
    logic [ROW_W-1:0]  addr;
  } vt_row_pick_t;

  typedef struct packed {
    logic                  valid;
    vt_pick_src_e          src;
    logic                  from_wq;
    logic [IDX_W-1:0]      idx;
    logic                  rmw;
    vt_col_cmd_e           cmd;
    logic [RANK_W-1:0]     rank;
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       bank;
    logic [COL_ADDR_W-1:0] addr;
  } vt_col_pick_t;

  // Bank index over every rank: rank, bank group, bank
  localparam int unsigned BANK_IDX_W = RANK_W + BANK_W;

  typedef logic [BANK_IDX_W-1:0] vt_bank_idx_t;

  // verilator lint_off UNUSEDSIGNAL
  // Struct arguments: each helper reads only a few fields
  function automatic vt_bank_idx_t bank_of(vt_line_addr_t a);
    return {a.rank, a.bg, a.bank};
  endfunction

  function automatic vt_bank_idx_t col_bank_of(vt_col_pick_t p);
    return {p.rank, p.bg, p.bank};
  endfunction

  // A row command touches bank b when it is that bank's ACT or PRE, or a
  // rank-level command of b's rank
  function automatic logic row_touches(vt_row_pick_t p, vt_bank_idx_t b);
    logic touch;
    touch = p.rank == b[BANK_IDX_W-1-:RANK_W];
    if (vt_tcheck_pkg::row_is_bank_cmd(p.cmd)) touch = {p.rank, p.bg, p.bank} == b;
    return p.valid && touch;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Ports beyond the build's count are never held
  function automatic logic port_held(logic [MAX_PORTS-1:0] hold, logic [PORT_W-1:0] port);
    return hold[port];
  endfunction

  // Column-to-column rules by the earlier command's kind (read or write), the
  // later one's kind, and whether they share the rank and bank group. Index
  // {prev_write, write, same_rank, same_bg}.
  localparam int unsigned COL_REL = 16;

  // Oldest requester: older[i][j] is set when entry i is older than entry j.
  // Entry i wins when no other requester is missing from its row, one AND-OR
  // tree per entry. Written on whole rows, so Verilator runs it as word
  // operations.
  function automatic logic [MAX_RQ-1:0] oldest(
      logic [MAX_RQ-1:0] req, logic [MAX_RQ-1:0][MAX_RQ-1:0] older, int unsigned depth);
    logic [MAX_RQ-1:0] live;
    logic [MAX_RQ-1:0] win;
    for (int unsigned i = 0; i < MAX_RQ; i++) live[i] = req[i] && i < depth;
    win = '0;
    for (int unsigned i = 0; i < depth; i++) begin
      win[i] = live[i] && !(|(live & ~older[i] & ~(MAX_RQ'(1) << i)));
    end
    return win;
  endfunction

endpackage
