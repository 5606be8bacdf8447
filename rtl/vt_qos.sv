// Admission from the ports and the scrubbers into the subchannel queues, with the per-port
// byte and ACT token buckets. Each subchannel has its own arbiter (vt_qos_arb); the byte
// bucket of a port is shared by all subchannels and is debited by every admission of the
// port, and the ACT bucket is debited by every ACT the schedulers issue for the port.
module vt_qos
  import vt_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 8,
    parameter  int unsigned NUM_SUBCH   = 2,
    parameter  int unsigned RQ_DEPTH    = 64,
    parameter  int unsigned WQ_DEPTH    = 32,
    localparam int unsigned PORT_IDX_W  = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned ACT_COUNT_W = 32
) (
    input logic    clk,
    input logic    rst_n,
    input vt_cfg_t cfg,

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
  localparam int unsigned ACT_RATE_W = $bits(cfg.port[0].act_rate);
  localparam int unsigned ACT_BURST_W = $bits(cfg.port[0].act_burst);
  localparam int unsigned ACT_FRAC_W = 16;
  localparam int unsigned DEBIT_W = $clog2(NUM_SUBCH + 1);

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
  logic [NUM_PORTS-1:0] act_hold;

  for (genvar k = 0; k < NUM_SUBCH; k++) begin : g_act
    assign act_valid[k] = act[k].act_valid;
    assign act_port[k] = act[k].act_port;
    assign act[k].act_hold = act_hold;
  end

  // Per-port buckets and ACT counters
  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_bucket
    logic [DEBIT_W-1:0] byte_debits;
    logic [DEBIT_W-1:0] act_debits;
    logic act_ok;

    always_comb begin
      byte_debits = '0;
      act_debits  = '0;
      for (int k = 0; k < NUM_SUBCH; k++) begin
        byte_debits += DEBIT_W'(grant[k][n]);
        act_debits += DEBIT_W'(act_valid[k] && act_port[k] == PORT_W'(n));
      end
    end

    vt_qos_bucket #(
        .RATE_W    (BYTE_RATE_W),
        .FRAC_W    (BYTE_FRAC_W),
        .BURST_W   (BYTE_BURST_W),
        .UNIT      (LINE_BYTES),
        .MAX_DEBITS(NUM_SUBCH)
    ) u_byte_bucket (
        .clk   (clk),
        .rst_n (rst_n),
        .rate  (cfg.port[n].byte_rate),
        .burst (cfg.port[n].byte_burst),
        .debits(byte_debits),
        .ok    (byte_ok[n])
    );

    vt_qos_bucket #(
        .RATE_W    (ACT_RATE_W),
        .FRAC_W    (ACT_FRAC_W),
        .BURST_W   (ACT_BURST_W),
        .UNIT      (1),
        .MAX_DEBITS(NUM_SUBCH)
    ) u_act_bucket (
        .clk   (clk),
        .rst_n (rst_n),
        .rate  (cfg.port[n].act_rate),
        .burst (cfg.port[n].act_burst),
        .debits(act_debits),
        .ok    (act_ok)
    );

    assign act_hold[n] = !act_ok;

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
