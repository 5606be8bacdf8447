// ACT governor, shared by the subchannels.
// It counts every ACT per subchannel, port and bank in an epoch and keeps a
// running hot-bank maximum per port, plus the maximum of the last complete epoch.
// The register read of one counter (ACTGOV_SEL / ACTGOV_COUNT) is served from a
// copy of the counter RAM and is valid two cycles after sel changes.
module vt_actgov
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 8,
    parameter  int unsigned NUM_SUBCH = 2,
    parameter  int unsigned NUM_RANKS = 2,
    localparam int unsigned SEL_W       = 10,
    localparam int unsigned REG_W       = 32,
    localparam int unsigned ABO_COUNT_W = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Every unit reads only its own fields of the shared configuration
    input  vt_cfg_t                                 cfg,
    // verilator lint_on UNUSEDSIGNAL
           vt_act_if.mon                            act          [NUM_SUBCH],
           vt_safe_if.gov                           safe         [NUM_SUBCH],
    // verilator lint_off UNUSEDSIGNAL
    // ABO attribution and the Max measurement take these; neither is built yet
    input  logic         [NUM_SUBCH-1:0]            alert_n,
    input  vt_row_slot_t [NUM_SUBCH-1:0]            row_issued,
    input  logic                                    abo_max_clear,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [NUM_SUBCH-1:0]            abo_event,
    input  logic         [    SEL_W-1:0]            sel,
    output logic         [    REG_W-1:0]            count,
    output logic         [    REG_W-1:0]            abo_max_rank,
    output logic         [    REG_W-1:0]            abo_max_bank,
    output logic         [NUM_PORTS-1:0][REG_W-1:0] abo_cost,
    output logic         [NUM_SUBCH-1:0][ABO_COUNT_W-1:0] abo_count
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);
  localparam int unsigned SUBCH_IDX_W = NUM_SUBCH > 1 ? $clog2(NUM_SUBCH) : 1;

  // ACTGOV_SEL fields
  localparam int unsigned SEL_PORT_LSB = 0;
  localparam int unsigned SEL_SUBCH_LSB = 3;
  localparam int unsigned SEL_BANK_LSB = 4;
  localparam int unsigned SEL_BANK_W = RANK_W + BANK_W;

  logic [ LONG_CYC_W-1:0]                             epoch_count;
  logic                                               epoch_end;
  logic [     PORT_W-1:0]                             sel_port_field;
  logic [ SEL_BANK_W-1:0]                             sel_bank_field;
  logic [ PORT_IDX_W-1:0]                             sel_port;
  logic [ BANK_IDX_W-1:0]                             sel_bank;
  logic [SUBCH_IDX_W-1:0]                             sel_subch;
  logic                                               sel_in_range;
  logic [SUBCH_IDX_W-1:0]                             sel_subch_q;
  logic [ PORT_IDX_W-1:0]                             sel_port_q;
  logic                                               sel_in_range_q;
  logic [  NUM_SUBCH-1:0][  COUNT_W-1:0]              sel_count;
  logic [  NUM_SUBCH-1:0][NUM_PORTS-1:0][COUNT_W-1:0] hot_max;
  // verilator lint_off UNUSEDSIGNAL
  // The previous epoch's maxima feed ABO attribution, which is not built yet
  logic [  NUM_SUBCH-1:0][NUM_PORTS-1:0][COUNT_W-1:0] hot_max_prev;
  // verilator lint_on UNUSEDSIGNAL

  // Alerts per subchannel, saturating
  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_abo_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        abo_count[k] <= '0;
      end else if (abo_event[k] && abo_count[k] != '1) begin
        abo_count[k] <= abo_count[k] + 1'b1;
      end
    end
  end

  // Epoch timer
  assign epoch_end = epoch_count + 1'b1 >= cfg.epoch_cyc;

  always_ff @(posedge clk) begin
    if (!rst_n || epoch_end) begin
      epoch_count <= '0;
    end else begin
      epoch_count <= epoch_count + 1'b1;
    end
  end

  // Register selection
  assign sel_port_field = sel[SEL_PORT_LSB+:PORT_W];
  assign sel_bank_field = sel[SEL_BANK_LSB+:SEL_BANK_W];
  assign sel_port = PORT_IDX_W'(sel_port_field);
  assign sel_bank = BANK_IDX_W'(sel_bank_field);
  assign sel_subch = SUBCH_IDX_W'(sel[SEL_SUBCH_LSB]);
  assign sel_in_range   = 32'(sel_port_field) < NUM_PORTS && 32'(sel[SEL_SUBCH_LSB]) < NUM_SUBCH &&
      32'(sel_bank_field) < BANKS;

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    vt_actgov_subch #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_RANKS(NUM_RANKS),
        .COUNT_W  (COUNT_W)
    ) u_subch (
        .clk         (clk),
        .rst_n       (rst_n),
        .epoch_end   (epoch_end),
        .act_valid   (act[s].act_valid),
        .act_port    (PORT_IDX_W'(act[s].act_port)),
        .act_bank    (BANK_IDX_W'({act[s].act_rank, act[s].act_bg, act[s].act_bank})),
        .sel_port    (sel_port),
        .sel_bank    (sel_bank),
        .sel_count   (sel_count[s]),
        .hot_max     (hot_max[s]),
        .hot_max_prev(hot_max_prev[s])
    );
  end

  // Timing-safe ACT cap per cadence period
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_cap
    vt_actgov_cap #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_RANKS(NUM_RANKS)
    ) u_cap (
        .clk         (clk),
        .rst_n       (rst_n),
        .cap         (cfg.safe_act_cap),
        .period_start(safe[s].period_start || safe[s].state == SAFE_OFF || safe[s].state == SAFE_ENTERING),
        .act_valid   (act[s].act_valid),
        .act_port    (PORT_IDX_W'(act[s].act_port)),
        .act_bank    (BANK_IDX_W'({act[s].act_rank, act[s].act_bg, act[s].act_bank})),
        .capped      (safe[s].capped)
    );
  end

  // Count and hot-bank maximum of the selection, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_subch_q    <= '0;
      sel_port_q     <= '0;
      sel_in_range_q <= 1'b0;
      count          <= '0;
    end else begin
      sel_subch_q    <= sel_subch;
      sel_port_q     <= sel_port;
      sel_in_range_q <= sel_in_range;
      if (sel_in_range_q) begin
        count <= {hot_max[sel_subch_q][sel_port_q], sel_count[sel_subch_q]};
      end else begin
        count <= '0;
      end
    end
  end

  assign abo_max_rank = '0;
  assign abo_max_bank = '0;
  assign abo_cost     = '0;

endmodule
