// Timing-safe slot engine of one subchannel.
// Slots of L cycles walk the slot table. A slot launched in cycle x takes its
// table entry in x, registers the owner's candidates in x + 1 and the oldest of
// them in x + 2, and presents the ACT to the issue stage in x + 3, so the ACT is
// driven four cycles after launch. Each ACT gets an in-flight record, aged from
// the cycle its ACT is driven, that has its RD or WR driven C cycles later and
// its PRE P cycles later (one more when a slot starts in that cycle), so nothing
// in a slot depends on another port. While the mode is entering, we close the
// rows that the drain left open, so the first slots find every bank closed.
module vt_sched_slot
  import vt_pkg::*;
  import vt_init_pkg::SAFE_RW_RESET;
  import vt_init_pkg::SAFE_FRAME;
  import vt_tcheck_pkg::TIMING_SET_RESET;
  import vt_sched_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 8,
    parameter  int unsigned NUM_RANKS = 2,
    parameter  int unsigned RQ_DEPTH  = 64,
    parameter  int unsigned WQ_DEPTH  = 32,
    localparam int unsigned BANKS     = NUM_RANKS * BANKS_PER_RANK
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input vt_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    vt_safe_if.sched_slot safe,

    // Queue entries
    input logic          [RQ_DEPTH-1:0]                rq_valid,
    input logic          [RQ_DEPTH-1:0]                rq_blocked,
    input vt_line_addr_t [RQ_DEPTH-1:0]                rq_addr,
    input logic          [RQ_DEPTH-1:0][   PORT_W-1:0] rq_port,
    input logic          [RQ_DEPTH-1:0][ RQ_DEPTH-1:0] rq_older,
    input logic          [RQ_DEPTH-1:0][MAX_PORTS-1:0] rq_waiters,
    input logic          [WQ_DEPTH-1:0]                wq_valid,
    input logic          [WQ_DEPTH-1:0]                wq_blocked,
    input vt_line_addr_t [WQ_DEPTH-1:0]                wq_addr,
    input logic          [WQ_DEPTH-1:0][   PORT_W-1:0] wq_port,
    input logic          [WQ_DEPTH-1:0]                wq_scrub,
    input logic          [WQ_DEPTH-1:0]                wq_need_rmw_rd,
    input logic          [WQ_DEPTH-1:0]                wq_wr_ready,
    input logic          [WQ_DEPTH-1:0][ WQ_DEPTH-1:0] wq_older,
    input logic          [WQ_DEPTH-1:0][MAX_PORTS-1:0] wq_waiters,

    // Alert back-off blocks ACTs; slot commands it stops are no configuration error
    input logic [NUM_RANKS-1:0] abo_block,

    // Ports without an ACT token
    input logic [NUM_PORTS-1:0] act_hold,

    // Entry close: banks whose PRE can go two cycles ahead (none on a rank in
    // power-down or self-refresh), ranks a maintenance owner closes itself, and
    // a maintenance row candidate on its way to the pick
    input logic [    BANKS-1:0] pre_soon,
    input logic [NUM_RANKS-1:0] maint_close,
    input logic                 maint_row_wait,

    // Commands driven this cycle
    // verilator lint_off UNUSEDSIGNAL
    input vt_row_slot_t row_cmd,
    input vt_col_slot_t col_cmd,
    // verilator lint_on UNUSEDSIGNAL

    output logic                active,
    output logic                busy,
    output vt_row_pick_t        row_pick,
    output logic   [PORT_W-1:0] row_payer,
    output vt_col_pick_t        col_pick
);

  localparam int unsigned RECORDS = 16;
  localparam int unsigned REC_W = $clog2(RECORDS);
  localparam int unsigned AGE_W = 8;
  localparam int unsigned DELAY_W = TCK_W - PHASE_W + 2;
  localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned BI_W = $clog2(BANKS);
  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);
  localparam logic [7:0] MIN_SLOT_LEN = 8'd2;
  localparam logic [7:0] FULL_FRAME = 8'(SAFE_SLOTS);
  // The first slot is launched so that its ACT is driven at tau = 8
  localparam logic [7:0] FIRST_WAIT = 8'd3;
  // Tail room of a WR at phase 2 before its PRE at phase 0
  localparam logic [TCK_W-1:0] WR_TAIL = TCK_W'(2);

  typedef struct packed {
    logic              valid;
    logic              from_wq;
    logic [IDX_W-1:0]  idx;
    logic              rmw;
    logic              write;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   bank;
  } vt_slot_win_t;

  typedef struct packed {
    logic             valid;
    logic             acted;
    logic             late;
    logic [AGE_W-1:0] age;
    vt_slot_win_t     win;
  } vt_slot_rec_t;

  function automatic logic [IDX_W-1:0] encode(logic [MAX_RQ-1:0] onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < MAX_RQ; i++) if (onehot[i]) idx = idx | IDX_W'(i);
    return idx;
  endfunction

  // Fixed offsets from the timing set
  logic [AGE_W-1:0] col_delay;
  logic [AGE_W-1:0] pre_delay;
  logic [7:0] slot_len;
  logic [7:0] frame_slots;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [AGE_W-1:0] col_delay_of(vt_timing_t t);
    return AGE_W'((t.t_rcd + TCK_W'(PHASES - 1)) >> PHASE_W);
  endfunction

  function automatic logic [AGE_W-1:0] pre_delay_of(vt_timing_t t);
    return col_delay_of(t) + AGE_W'(DELAY_W'((t.t_wrp + WR_TAIL + TCK_W'(PHASES - 1)) >> PHASE_W));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [7:0] slot_len_of(logic [7:0] value);
    return (value < MIN_SLOT_LEN) ? MIN_SLOT_LEN : value;
  endfunction

  function automatic logic [7:0] frame_slots_of(logic [7:0] value);
    return (value == '0 || value > FULL_FRAME) ? FULL_FRAME : value;
  endfunction

  // SAFE_FRAME after reset
  localparam logic [7:0] SLOT_LEN_RESET = SAFE_RW_RESET[SAFE_FRAME][7:0];
  localparam logic [7:0] FRAME_SLOTS_RESET = SAFE_RW_RESET[SAFE_FRAME][23:16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_delay   <= col_delay_of(TIMING_SET_RESET);
      pre_delay   <= pre_delay_of(TIMING_SET_RESET);
      slot_len    <= slot_len_of(SLOT_LEN_RESET);
      frame_slots <= frame_slots_of(FRAME_SLOTS_RESET);
    end else begin
      col_delay   <= col_delay_of(cfg.timing);
      pre_delay   <= pre_delay_of(cfg.timing);
      slot_len    <= slot_len_of(cfg.safe.slot_len);
      frame_slots <= frame_slots_of(cfg.safe.frame_slots);
    end
  end

  // Frame
  logic [7:0] slot_wait;
  logic [SAFE_SLOT_W-1:0] slot_index;
  logic launch;

  // No slot is launched once the mode has reached off, so normal scheduling
  // never meets a slot that is still in flight
  assign launch = active && safe.state != SAFE_OFF && slot_wait == '0 && !safe.hold_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      slot_wait  <= '0;
      slot_index <= '0;
    end else if (safe.start) begin
      active     <= 1'b1;
      slot_wait  <= FIRST_WAIT;
      slot_index <= '0;
    end else if (safe.state == SAFE_OFF) begin
      active <= 1'b0;
    end else if (active) begin
      if (slot_wait != '0) begin
        slot_wait <= slot_wait - 1'b1;
      end else if (launch) begin
        slot_wait  <= slot_len - 1'b1;
        slot_index <= (32'(slot_index) + 1 >= 32'(frame_slots)) ? '0 : slot_index + 1'b1;
      end
    end
  end

  // Stage 1: table entry
  vt_safe_slot_t entry_q;
  logic launch_q1;
  logic launch_q2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_q1 <= 1'b0;
      launch_q2 <= 1'b0;
      entry_q   <= '0;
    end else begin
      launch_q1 <= launch;
      launch_q2 <= launch_q1;
      entry_q   <= cfg.safe.slot[slot_index];
      if (32'(cfg.safe.slot[slot_index].owner) >= NUM_PORTS) entry_q.dir <= SLOT_IDLE;
    end
  end

  // Stage 2: the owner's candidates
  logic [RQ_DEPTH-1:0] rq_taken;
  logic [WQ_DEPTH-1:0] wq_taken;
  vt_slot_win_t winner_q;
  logic [RQ_DEPTH-1:0] rq_cand;
  logic [WQ_DEPTH-1:0] wq_cand;
  logic [RQ_DEPTH-1:0] rq_cand_q;
  logic [WQ_DEPTH-1:0] wq_cand_q;
  logic read_slot_q;
  logic [PORT_IDX_W-1:0] owner_q;
  logic [BANKS-1:0] owner_capped;
  logic owner_held;
  logic [MAX_PORTS-1:0] owner_bit;
  logic [BANKS-1:0] row_open_q;
  logic [RQ_DEPTH-1:0] rq_open;
  logic [WQ_DEPTH-1:0] wq_open;
  logic [RQ_DEPTH-1:0] rq_open_q;
  logic [WQ_DEPTH-1:0] wq_open_q;

  // The owner's hold is sampled in the same cycle, relative to the ACT, as
  // stage 1 samples it for the pick, so the reservation in admission covers
  // the slot ACT as well. A held owner leaves its slot idle.
  assign owner_capped = safe.capped[PORT_IDX_W'(entry_q.owner)];
  assign owner_held = act_hold[PORT_IDX_W'(entry_q.owner)];
  assign owner_bit = MAX_PORTS'(1) << entry_q.owner;

  // The owner also takes the head of any line chain that one of its entries
  // waits on, whatever port the head belongs to, and pays for it. A head of a
  // port without tokens would otherwise hold the owner's entries behind it for
  // as long as the mode is on.

  always_comb begin
    automatic logic reading = entry_q.dir == SLOT_READ;
    automatic logic writing = entry_q.dir == SLOT_WRITE;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      automatic logic just_won = winner_q.valid && !winner_q.from_wq && winner_q.idx == IDX_W'(i);
      automatic logic for_owner = rq_port[i] == entry_q.owner || |(rq_waiters[i] & owner_bit);
      rq_cand[i] = reading && rq_valid[i] && !rq_blocked[i] && !rq_taken[i] && !just_won &&
          for_owner && rq_addr[i].rank == entry_q.rank &&
          rq_addr[i].bg == entry_q.bg && !owner_held && !owner_capped[BI_W'(bank_of(rq_addr[i]))];
      rq_open[i] = row_open_q[BI_W'(bank_of(rq_addr[i]))];
    end
    for (int unsigned j = 0; j < WQ_DEPTH; j++) begin
      automatic logic just_won = winner_q.valid && winner_q.from_wq && winner_q.idx == IDX_W'(j);
      automatic logic for_owner = wq_port[j] == entry_q.owner || |(wq_waiters[j] & owner_bit);
      automatic
      logic
      kind_ok = reading ? wq_need_rmw_rd[j] : (writing && wq_wr_ready[j] && !wq_need_rmw_rd[j]);
      wq_cand[j] = kind_ok && wq_valid[j] && !wq_blocked[j] && !wq_scrub[j] && !wq_taken[j] &&
          !just_won && for_owner && wq_addr[j].rank == entry_q.rank &&
          wq_addr[j].bg == entry_q.bg && !owner_held && !owner_capped[BI_W'(bank_of(wq_addr[j]))];
      wq_open[j] = row_open_q[BI_W'(bank_of(wq_addr[j]))];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_cand_q   <= '0;
      wq_cand_q   <= '0;
      rq_open_q   <= '0;
      wq_open_q   <= '0;
      read_slot_q <= 1'b0;
      owner_q     <= '0;
    end else begin
      rq_cand_q   <= launch_q1 ? rq_cand : '0;
      wq_cand_q   <= launch_q1 ? wq_cand : '0;
      rq_open_q   <= rq_open;
      wq_open_q   <= wq_open;
      read_slot_q <= entry_q.dir == SLOT_READ;
      owner_q     <= PORT_IDX_W'(entry_q.owner);
    end
  end

  // Stage 3: the oldest candidate. In a read slot a port's reads and its
  // read-modify-write reads take turns when both wait.
  vt_slot_rec_t [RECORDS-1:0] rec_q;
  logic [REC_W-1:0] alloc_q;
  logic [NUM_PORTS-1:0] rmw_turn_q;
  logic [MAX_RQ-1:0] rq_oldest;
  logic [MAX_RQ-1:0] wq_oldest;
  logic [MAX_RQ-1:0][MAX_RQ-1:0] rq_older_x;
  logic [MAX_RQ-1:0][MAX_RQ-1:0] wq_older_x;
  logic pick_wq;
  logic both_kinds;
  logic records_full;
  logic winner_open;
  logic picking;
  vt_slot_win_t winner_d;

  always_comb begin
    rq_older_x = '0;
    wq_older_x = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) rq_older_x[i] = MAX_RQ'(rq_older[i]);
    for (int unsigned j = 0; j < WQ_DEPTH; j++) wq_older_x[j] = MAX_RQ'(wq_older[j]);
  end

  assign rq_oldest = oldest(MAX_RQ'(rq_cand_q), rq_older_x, RQ_DEPTH);
  assign wq_oldest = oldest(MAX_RQ'(wq_cand_q), wq_older_x, WQ_DEPTH);
  assign both_kinds = |rq_cand_q && |wq_cand_q;
  assign pick_wq = |wq_cand_q && (!(|rq_cand_q) || rmw_turn_q[owner_q]);
  assign records_full = rec_q[alloc_q].valid;
  assign winner_open = pick_wq ? |(wq_oldest & MAX_RQ'(wq_open_q)) : |(rq_oldest & MAX_RQ'(rq_open_q));
  assign picking = launch_q2 && safe.state != SAFE_OFF && (|rq_cand_q || |wq_cand_q);

  always_comb begin
    automatic vt_line_addr_t a;
    a = '0;
    for (int unsigned i = 0; i < RQ_DEPTH; i++) if (!pick_wq && rq_oldest[i]) a = a | rq_addr[i];
    for (int unsigned j = 0; j < WQ_DEPTH; j++) if (pick_wq && wq_oldest[j]) a = a | wq_addr[j];
    winner_d.valid   = picking && !records_full && !winner_open;
    winner_d.from_wq = pick_wq;
    winner_d.idx     = encode(pick_wq ? wq_oldest : rq_oldest);
    winner_d.rmw     = pick_wq && read_slot_q;
    winner_d.write   = pick_wq && !read_slot_q;
    winner_d.rank    = a.rank;
    winner_d.bg      = a.bg;
    winner_d.bank    = a.bank;
  end

  logic [PORT_IDX_W-1:0] payer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      winner_q   <= '0;
      payer_q    <= '0;
      rmw_turn_q <= '0;
    end else begin
      winner_q <= winner_d;
      payer_q  <= owner_q;
      if (winner_d.valid && read_slot_q && both_kinds) rmw_turn_q[owner_q] <= !pick_wq;
    end
  end

  // In-flight records
  logic act_seen;
  logic col_seen;
  logic pre_seen;
  logic [RECORDS-1:0] col_due;
  logic [RECORDS-1:0] col_check;
  logic [RECORDS-1:0] pre_due;
  logic [RECORDS-1:0] pre_check;
  logic [RECORDS-1:0] act_check;
  logic [RQ_DEPTH-1:0] rq_release;
  logic [WQ_DEPTH-1:0] wq_release;
  logic [NUM_RANKS-1:0] abo_block_q;
  logic slot_err;

  assign act_seen = row_cmd.valid && row_cmd.cmd == ROW_ACT;
  assign pre_seen = row_cmd.valid && row_cmd.cmd == ROW_PRE;
  assign col_seen = col_cmd.valid && col_cmd.cmd != COL_MRR;

  always_comb begin
    rq_release = '0;
    wq_release = '0;
    slot_err   = 1'b0;
    for (int unsigned r = 0; r < RECORDS; r++) begin
      automatic vt_slot_rec_t rec = rec_q[r];
      automatic logic acted = rec.acted || (rec.age == '0 && act_seen);
      act_check[r] = rec.valid && rec.age == '0;
      col_due[r] = rec.valid && acted && rec.age + AGE_W'(2) == col_delay;
      col_check[r] = rec.valid && rec.acted && rec.age == col_delay;
      pre_due[r]   = rec.valid && acted && (rec.late ? rec.age + AGE_W'(1) == pre_delay
          : rec.age + AGE_W'(2) == pre_delay && !launch_q2);
      pre_check[r] = rec.valid && rec.acted && rec.age == pre_delay + AGE_W'(rec.late);

      // The entry goes back to the candidates once its column command is
      // driven or dropped, or when its ACT is dropped
      if ((act_check[r] && !act_seen) || col_check[r]) begin
        if (rec.win.from_wq) wq_release[WQ_W'(rec.win.idx)] = 1'b1;
        else rq_release[RQ_W'(rec.win.idx)] = 1'b1;
      end
      // Each command was kept or dropped by the issue stage a cycle before we
      // check it, so the alert block of that cycle decides whether a drop is an error
      if (!abo_block_q[rec.win.rank] &&
          ((act_check[r] && !act_seen) || (col_check[r] && !col_seen) || (pre_check[r] && !pre_seen))) begin
        slot_err = 1'b1;
      end
    end
    if (picking && (records_full || winner_open)) slot_err = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abo_block_q <= '0;
    end else begin
      abo_block_q <= abo_block;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_q    <= '0;
      alloc_q  <= '0;
      rq_taken <= '0;
      wq_taken <= '0;
    end else begin
      for (int unsigned r = 0; r < RECORDS; r++) begin
        if (rec_q[r].valid) begin
          rec_q[r].age <= rec_q[r].age + 1'b1;
          if (act_check[r]) begin
            rec_q[r].acted <= act_seen;
            if (!act_seen) rec_q[r].valid <= 1'b0;
          end
          if (rec_q[r].acted && !rec_q[r].late && rec_q[r].age + AGE_W'(2) == pre_delay && launch_q2) begin
            rec_q[r].late <= 1'b1;
          end
          if (pre_check[r]) rec_q[r].valid <= 1'b0;
        end
      end
      if (winner_q.valid) begin
        rec_q[alloc_q] <= '{valid: 1'b1, acted: 1'b0, late: 1'b0, age: '0, win: winner_q};
        alloc_q <= alloc_q + 1'b1;
      end
      for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
        if (winner_q.valid && !winner_q.from_wq && winner_q.idx == IDX_W'(i)) rq_taken[i] <= 1'b1;
        else if (rq_release[i]) rq_taken[i] <= 1'b0;
      end
      for (int unsigned j = 0; j < WQ_DEPTH; j++) begin
        if (winner_q.valid && winner_q.from_wq && winner_q.idx == IDX_W'(j)) wq_taken[j] <= 1'b1;
        else if (wq_release[j]) wq_taken[j] <= 1'b0;
      end
    end
  end

  logic [RECORDS-1:0] rec_valid;

  always_comb begin
    for (int unsigned r = 0; r < RECORDS; r++) rec_valid[r] = rec_q[r].valid;
  end

  // Rows open on the device, from the row commands driven
  logic [BI_W-1:0] row_bank;

  assign row_bank = BI_W'({row_cmd.rank, row_cmd.bg, row_cmd.bank});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open_q <= '0;
    end else if (row_cmd.valid) begin
      unique case (row_cmd.cmd)
        ROW_ACT: row_open_q[row_bank] <= 1'b1;
        ROW_PRE: row_open_q[row_bank] <= 1'b0;
        ROW_PREAB: begin
          for (int unsigned b = 0; b < BANKS; b++) begin
            if (32'(b / BANKS_PER_RANK) == 32'(row_cmd.rank)) row_open_q[b] <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // Entry closes the rows left open, one PRE a cycle, once the queues are dry.
  // The bank of the last PRE is skipped for a cycle because its row is still
  // shown open until that PRE has been driven. A PRE the issue stage drops is
  // simply tried again.
  // The close PRE takes the row slot ahead of stage 2, so it must never wait on
  // a rank there. We offer it only where its timing is in view, which leaves out
  // a sleeping rank until the power owner's PDX has woken it, skip ranks that a
  // maintenance owner closes with its own PREab, and step aside while a
  // maintenance candidate heads for the pick.
  logic closing;
  logic [BANKS-1:0] close_ok_q;
  logic [BANKS-1:0] close_left;
  logic [BANKS-1:0] close_pick;
  logic [BANKS-1:0] close_last_q;
  vt_bank_idx_t close_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_ok_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) close_ok_q[b] <= pre_soon[b] && !maint_close[b/BANKS_PER_RANK];
    end
  end

  assign closing = safe.state == SAFE_ENTERING && !(|rq_valid) && !(|wq_valid) && !(|rec_valid) &&
      !maint_row_wait;
  assign close_left = row_open_q & ~close_last_q & close_ok_q;
  assign close_pick = close_left & (~close_left + 1'b1);

  always_comb begin
    close_bank = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (close_pick[b]) close_bank = close_bank | BANK_IDX_W'(b);
    end
  end

  // Commands presented to the issue stage
  vt_col_pick_t col_q;
  vt_row_pick_t pre_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_q        <= '0;
      pre_q        <= '0;
      close_last_q <= '0;
    end else begin
      col_q        <= '0;
      pre_q        <= '0;
      close_last_q <= '0;
      if (closing && close_left != '0) begin
        pre_q <= '{
            valid: 1'b1,
            src: SRC_CLOSE,
            from_wq: 1'b0,
            idx: '0,
            cmd: ROW_PRE,
            rank: close_bank[BANK_W+:RANK_W],
            bg: close_bank[BA_W+:BG_W],
            bank: close_bank[BA_W-1:0],
            addr: '0
        };
        close_last_q <= close_pick;
      end
      for (int unsigned r = 0; r < RECORDS; r++) begin
        if (col_due[r]) begin
          col_q <= '{
              valid: 1'b1,
              src: SRC_QUEUE,
              from_wq: rec_q[r].win.from_wq,
              idx: rec_q[r].win.idx,
              rmw: rec_q[r].win.rmw,
              cmd: rec_q[r].win.write ? COL_WR : COL_RD,
              rank: rec_q[r].win.rank,
              bg: rec_q[r].win.bg,
              bank: rec_q[r].win.bank,
              addr: '0
          };
        end
        if (pre_due[r]) begin
          pre_q <= '{
              valid: 1'b1,
              src: SRC_CLOSE,
              from_wq: 1'b0,
              idx: '0,
              cmd: ROW_PRE,
              rank: rec_q[r].win.rank,
              bg: rec_q[r].win.bg,
              bank: rec_q[r].win.bank,
              addr: '0
          };
        end
      end
    end
  end

  always_comb begin
    row_pick = pre_q;
    if (winner_q.valid) begin
      row_pick = '{
          valid: 1'b1,
          src: SRC_QUEUE,
          from_wq: winner_q.from_wq,
          idx: winner_q.idx,
          cmd: ROW_ACT,
          rank: winner_q.rank,
          bg: winner_q.bg,
          bank: winner_q.bank,
          addr: '0
      };
    end
  end

  assign row_payer = PORT_W'(payer_q);
  assign col_pick = col_q;

  // Status
  logic slot_err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_err_q <= 1'b0;
    end else begin
      slot_err_q <= slot_err;
    end
  end

  assign safe.slot_err = slot_err_q;

  // Leaving waits for the queues only while the slots still take requests. A
  // whole frame without a pick hands what is left to normal scheduling, because
  // no slot of its port may name that rank and bank group.
  logic [7:0] idle_slots_q;
  logic stalled;

  assign stalled = idle_slots_q >= frame_slots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_slots_q <= '0;
    end else if (safe.state != SAFE_LEAVING) begin
      idle_slots_q <= '0;
    end else if (launch_q2) begin
      if (winner_d.valid) idle_slots_q <= '0;
      else if (!stalled) idle_slots_q <= idle_slots_q + 1'b1;
    end
  end

  // Busy while a slot can still drive a command, while entering until every row
  // is closed, and while leaving until the queues are empty or stalled. A launch
  // whose pick has not started is dropped at off.
  assign busy = launch_q2 || winner_q.valid || |rec_valid ||
      (safe.state == SAFE_ENTERING && |row_open_q) ||
      (safe.state == SAFE_LEAVING && (|rq_valid || |wq_valid) && !stalled);

endmodule
