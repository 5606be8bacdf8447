// Admission from the ports and the scrubbers into the subchannel queues, with the per-port
// byte and ACT token buckets. Each subchannel has its own arbiter (vt_qos_arb); the byte
// bucket of a port is shared by all subchannels and is debited by every admission of the
// port. The ACT bucket is debited by every ACT the schedulers issue for the port, and each
// scheduler's hold is taken from the tokens left after every ACT that may already be past
// its pick, so a port never issues an ACT without a token. The schedulers also learn which
// ports have a token or will have one within TOKEN_LEAD cycles, so that a subchannel can
// be in drain mode by the time its turn allows a write miss.
module vt_qos
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 8,
    parameter  int unsigned NUM_SUBCH   = 2,
    parameter  int unsigned RQ_DEPTH    = 64,
    parameter  int unsigned WQ_DEPTH    = 32,
    localparam int unsigned PORT_IDX_W  = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned ACT_COUNT_W = 32,
    localparam int unsigned ACT_RATE_W  = 16
) (
    input logic    clk,
    input logic    rst_n,
    input vt_cfg_t cfg,

    // ACT rate in force per port, from the ACT governor
    input logic [NUM_PORTS-1:0][ACT_RATE_W-1:0] act_rate,

    vt_linereq_if.qos req  [NUM_PORTS],
    vt_admit_if.qos   admit[NUM_SUBCH],
    vt_act_if.qos     act  [NUM_SUBCH],

    // Patrol scrub requests, one per subchannel
    input  logic    [NUM_SUBCH-1:0] scrub_valid,
    input  vt_req_t [NUM_SUBCH-1:0] scrub_req,
    output logic    [NUM_SUBCH-1:0] scrub_ready,

    // Timing-safe mode and the port whose admission cycle this is
    input vt_safe_state_e                  safe_state,
    input logic           [PORT_IDX_W-1:0] safe_port,

    // ACTs issued per port, saturating
    output logic [NUM_PORTS-1:0][ACT_COUNT_W-1:0] act_count
);

  localparam int unsigned BYTE_RATE_W = $bits(cfg.port[0].byte_rate);
  localparam int unsigned BYTE_BURST_W = $bits(cfg.port[0].byte_burst);
  localparam int unsigned BYTE_FRAC_W = 8;
  localparam int unsigned ACT_BURST_W = $bits(cfg.port[0].act_burst);
  localparam int unsigned ACT_FRAC_W = 16;
  localparam int unsigned DEBIT_W = $clog2(NUM_SUBCH + 1);
  // Up to three ACTs per subchannel are unseen by the bucket: the one reported this cycle,
  // the one in the pick register and the one being picked
  localparam int unsigned RESERVE_MAX = 3 * NUM_SUBCH;
  localparam int unsigned RESERVE_W = $clog2(RESERVE_MAX + 1);
  localparam int unsigned LATE_MAX = 2 * NUM_SUBCH;
  localparam int unsigned UNITS_W = $clog2(RESERVE_MAX + NUM_SUBCH + 1);
  localparam int unsigned SPARE_W = UNITS_W + 1;
  localparam int unsigned SUBCH_IDX_W = NUM_SUBCH > 1 ? $clog2(NUM_SUBCH) : 1;
  localparam logic signed [SPARE_W-1:0] SPARE_ALL = SPARE_W'(NUM_SUBCH);
  localparam logic signed [SPARE_W-1:0] SPARE_ONE = SPARE_W'(1);
  // A drain starts two cycles after its writes are counted
  localparam int unsigned TOKEN_LEAD = 4;

  // Port heads, regrouped per subchannel
  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0]                 rd_valid;
  vt_req_t [NUM_SUBCH-1:0][NUM_PORTS-1:0]                 rd_req;
  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0]                 rd_ready;
  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0]                 wr_valid;
  vt_req_t [NUM_SUBCH-1:0][NUM_PORTS-1:0]                 wr_req;
  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0][    LINE_W-1:0] wr_data;
  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0][LINE_BYTES-1:0] wr_strb;
  logic    [NUM_SUBCH-1:0][NUM_PORTS-1:0]                 wr_ready;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_port
    logic [NUM_SUBCH-1:0] port_rd_ready;
    logic [NUM_SUBCH-1:0] port_wr_ready;

    for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_subch
      assign rd_valid[k][n] = req[n].rd_valid[k];
      assign rd_req[k][n] = req[n].rd_req[k];
      assign wr_valid[k][n] = req[n].wr_valid[k];
      assign wr_req[k][n] = req[n].wr_req[k];
      assign wr_data[k][n] = req[n].wr_data[k];
      assign wr_strb[k][n] = req[n].wr_strb[k];
      assign port_rd_ready[k] = rd_ready[k][n];
      assign port_wr_ready[k] = wr_ready[k][n];
    end

    assign req[n].rd_ready = port_rd_ready;
    assign req[n].wr_ready = port_wr_ready;
  end

  // One arbiter per subchannel
  logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0] byte_ok;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_arb
    vt_qos_arb #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_SUBCH(NUM_SUBCH),
        .RQ_DEPTH (RQ_DEPTH),
        .WQ_DEPTH (WQ_DEPTH)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .cfg        (cfg),
        .rd_valid   (rd_valid[k]),
        .rd_req     (rd_req[k]),
        .rd_ready   (rd_ready[k]),
        .wr_valid   (wr_valid[k]),
        .wr_req     (wr_req[k]),
        .wr_data    (wr_data[k]),
        .wr_strb    (wr_strb[k]),
        .wr_ready   (wr_ready[k]),
        .scrub_valid(scrub_valid[k]),
        .scrub_req  (scrub_req[k]),
        .scrub_ready(scrub_ready[k]),
        .byte_ok    (byte_ok),
        .safe_state (safe_state),
        .safe_port  (safe_port),
        .admit      (admit[k]),
        .grant      (grant[k])
    );
  end

  // ACT reports from every scheduler
  logic [NUM_SUBCH-1:0] act_valid;
  logic [NUM_SUBCH-1:0][PORT_W-1:0] act_port;
  logic [NUM_SUBCH-1:0] pick_act;
  logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] act_hold;
  logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] allowed;
  logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] allowed_q;
  logic [NUM_SUBCH-1:0][NUM_PORTS-1:0] allowed_qq;
  logic [NUM_PORTS-1:0] token_due;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_act
    assign act_valid[k] = act[k].act_valid;
    assign act_port[k] = act[k].act_port;
    assign pick_act[k] = act[k].pick_act;
    assign act_hold[k] = ~allowed[k];
    assign act[k].act_hold = act_hold[k];
    assign act[k].act_token = token_due;
  end

  // A subchannel that was allowed a port in the previous cycle may be picking one of its ACTs
  // now, and one allowed two cycles ago may hold it in its pick register. Both count as
  // taken until the report shows whether the ACT went.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allowed_q  <= '0;
      allowed_qq <= '0;
    end else begin
      allowed_q  <= allowed;
      allowed_qq <= allowed_q;
    end
  end

  // Per-port buckets and ACT counters
  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_bucket
    logic [DEBIT_W-1:0] byte_debits;
    logic [DEBIT_W-1:0] act_debits;
    logic [LATE_MAX:0] late;
    logic [NUM_SUBCH-1:0][LATE_MAX:0] fits;
    logic [NUM_SUBCH-1:0][LATE_MAX:0] fits_d;
    logic [RESERVE_W-1:0] early_d;
    logic [UNITS_W-1:0] act_units_d;
    logic signed [SPARE_W-1:0] head_d;
    logic [SUBCH_IDX_W-1:0] turn;
    logic [SUBCH_IDX_W-1:0] turn_d;
    logic turn_used;
    // verilator lint_off UNUSEDSIGNAL
    // Admission needs only the byte bucket's ok, the scheduler only the ACT bucket's units
    // and due
    logic byte_units_d;
    logic byte_due;
    logic act_ok;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      byte_debits = '0;
      act_debits  = '0;
      for (int k = 0; k < NUM_SUBCH; k++) begin
        byte_debits += DEBIT_W'(grant[k][n]);
        act_debits += DEBIT_W'(act_valid[k] && act_port[k] == PORT_W'(n));
      end
    end

    // Late count as a thermometer, one subchannel's pair of terms at a time
    always_comb begin
      logic [LATE_MAX:0] merged;
      logic picked;
      logic issued;
      late = '0;
      late[0] = 1'b1;
      for (int k = 0; k < NUM_SUBCH; k++) begin
        picked = pick_act[k] && allowed_qq[k][n];
        issued = act_valid[k] && act_port[k] == PORT_W'(n);
        merged = late;
        for (int c = 1; c <= LATE_MAX; c++) begin
          merged[c] = late[c] || ((picked || issued) && late[c-1]) ||
              (c >= 2 && picked && issued && late[(c >= 2) ? c - 2 : 0]);
        end
        late = merged;
      end
    end

    for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_allowed
      assign allowed[k][n] = &(fits[k] | ~late);
    end

    // A single spare token goes to the subchannel whose turn it is. The turn moves on only
    // once its holder has been allowed the port. A turn that moved every cycle would lock
    // to the one-cycle reservation of an idle subchannel and starve the others at burst 1.
    always_comb begin
      turn_used = 1'b0;
      for (int k = 0; k < NUM_SUBCH; k++) begin
        turn_used |= allowed[k][n] && turn == SUBCH_IDX_W'(k);
      end
    end

    assign turn_d = !turn_used ? turn : (32'(turn) + 1 >= NUM_SUBCH) ? '0 : turn + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        turn <= '0;
      end else begin
        turn <= turn_d;
      end
    end

    // Reservations split by arrival. The ones from the previous cycle's holds are
    // known early, so a cycle ahead we work out the hold for every possible count of
    // the late ones (this cycle's ACTs and pick-register ACTs), and the count picks the
    // answer. The late count is kept as a thermometer code, which is quicker than a sum.
    always_comb begin
      early_d = '0;
      for (int k = 0; k < NUM_SUBCH; k++) begin
        early_d += RESERVE_W'(allowed[k][n]);
      end
      head_d = $signed(SPARE_W'(act_units_d)) - $signed(SPARE_W'(early_d));
      for (int k = 0; k < NUM_SUBCH; k++) begin
        for (int c = 0; c <= LATE_MAX; c++) begin
          fits_d[k][c] = head_d - $signed(SPARE_W'(c)) >= SPARE_ALL ||
              (head_d - $signed(SPARE_W'(c)) >= SPARE_ONE && turn_d == SUBCH_IDX_W'(k));
        end
      end
    end

    // The bucket is empty after reset, so no hold fits
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fits <= '0;
      end else begin
        fits <= fits_d;
      end
    end

    vt_qos_bucket #(
        .RATE_W    (BYTE_RATE_W),
        .FRAC_W    (BYTE_FRAC_W),
        .BURST_W   (BYTE_BURST_W),
        .UNIT      (LINE_BYTES),
        .MAX_DEBITS(NUM_SUBCH),
        .UNITS_W   (1)
    ) u_byte_bucket (
        .clk    (clk),
        .rst_n  (rst_n),
        .rate   (cfg.port[n].byte_rate),
        .burst  (cfg.port[n].byte_burst),
        .debits (byte_debits),
        .ok     (byte_ok[n]),
        .units_d(byte_units_d),
        .due    (byte_due)
    );

    vt_qos_bucket #(
        .RATE_W    (ACT_RATE_W),
        .FRAC_W    (ACT_FRAC_W),
        .BURST_W   (ACT_BURST_W),
        .UNIT      (1),
        .MAX_DEBITS(NUM_SUBCH),
        .UNITS_W   (UNITS_W),
        .LEAD      (TOKEN_LEAD)
    ) u_act_bucket (
        .clk    (clk),
        .rst_n  (rst_n),
        .rate   (act_rate[n]),
        .burst  (cfg.port[n].act_burst),
        .debits (act_debits),
        .ok     (act_ok),
        .units_d(act_units_d),
        .due    (token_due[n])
    );

    // Saturating ACT count
    logic [ACT_COUNT_W:0] act_sum;

    assign act_sum = {1'b0, act_count[n]} + (ACT_COUNT_W + 1)'(act_debits);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        act_count[n] <= '0;
      end else if (act_sum[ACT_COUNT_W]) begin
        act_count[n] <= '1;
      end else begin
        act_count[n] <= act_sum[ACT_COUNT_W-1:0];
      end
    end
  end

endmodule
