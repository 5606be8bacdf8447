// ABO attribution of one subchannel.
// When an alert is seen we take each port's hot-bank count as the larger of its
// running and its previous epoch's maximum, find the highest with a registered
// compare tree and mark every port at or above half of it. The recovery time is
// counted from the alert until the ACT gate opens, or until the next alert of the
// same recovery, and is then charged to the marked ports.
module vt_actgov_abo #(
    parameter  int unsigned NUM_PORTS = 8,
    parameter  int unsigned COUNT_W   = 16,
    localparam int unsigned COST_W    = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              abo_event,
    input  logic                              abo_active,
    input  logic [NUM_PORTS-1:0][COUNT_W-1:0] hot_max,
    input  logic [NUM_PORTS-1:0][COUNT_W-1:0] hot_max_prev,
    output logic                              attribute,
    output logic [NUM_PORTS-1:0]              attributed,
    output logic                              charge,
    output logic [   COST_W-1:0]              charge_cycles
);

  localparam int unsigned LEVELS = $clog2(NUM_PORTS);
  localparam int unsigned TREE_W = 1 << LEVELS;

  // Hot-bank counts at the alert, and the compare tree above them
  logic [LEVELS:0][TREE_W-1:0][COUNT_W-1:0] tree;
  logic [LEVELS:0] stage_valid;
  logic [COUNT_W-1:0] highest;
  logic [NUM_PORTS-1:0] marked;

  // Nodes past the ports stay at zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree <= '0;
    end else begin
      if (abo_event) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          tree[0][p] <= (hot_max[p] > hot_max_prev[p]) ? hot_max[p] : hot_max_prev[p];
        end
      end
      for (int unsigned l = 1; l <= LEVELS; l++) begin
        if (stage_valid[l-1]) begin
          for (int unsigned i = 0; i < (TREE_W >> l); i++) begin
            tree[l][i] <= (tree[l-1][2*i] > tree[l-1][2*i+1]) ? tree[l-1][2*i] : tree[l-1][2*i+1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= (LEVELS + 1)'({stage_valid, abo_event});
    end
  end

  // A port with no ACT counted is never charged
  assign highest = tree[LEVELS][0];
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      marked[p] = tree[0][p] != '0 && {tree[0][p], 1'b0} >= {1'b0, highest};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      attribute  <= 1'b0;
      attributed <= '0;
    end else begin
      attribute <= stage_valid[LEVELS];
      if (stage_valid[LEVELS]) attributed <= marked;
    end
  end

  // Recovery time. The alert was seen the cycle before abo_event, so a new ABO starts
  // at two cycles, and a new alert within a recovery takes its own cycle from the
  // previous one.
  logic              running;
  logic [COST_W-1:0] elapsed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running       <= 1'b0;
      elapsed       <= '0;
      charge        <= 1'b0;
      charge_cycles <= '0;
    end else begin
      charge <= 1'b0;
      if (abo_event) begin
        running <= 1'b1;
        elapsed <= COST_W'(2);
        if (running) begin
          charge        <= 1'b1;
          charge_cycles <= elapsed - 1'b1;
        end
      end else if (running && !abo_active) begin
        running       <= 1'b0;
        charge        <= 1'b1;
        charge_cycles <= elapsed;
      end else if (running && elapsed != '1) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

endmodule
