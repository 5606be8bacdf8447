// Age matrix of one queue: older[i][j] is set when entry i was admitted before entry j
module vt_txq_age #(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        insert,
    input  logic [IDX_W-1:0]            insert_idx,
    output logic [DEPTH-1:0][DEPTH-1:0] older
);

  logic [DEPTH-1:0][DEPTH-1:0] older_q;

  // A new entry is younger than every other, live or not; freed entries need
  // no update because the scheduler masks them with their valid bit. Each row
  // is one vector so that Verilator updates it a word at a time rather than
  // in a block per cell.
  for (genvar i = 0; i < DEPTH; i++) begin : g_row
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older_q[i] <= '0;
      end else if (insert && insert_idx == IDX_W'(i)) begin
        older_q[i] <= '0;
      end else if (insert) begin
        older_q[i] <= older_q[i] | DEPTH'(1) << insert_idx;
      end
    end

    // The diagonal flop is never set, and masking it lets synthesis drop it
    assign older[i] = older_q[i] & ~(DEPTH'(1) << i);
  end

endmodule
