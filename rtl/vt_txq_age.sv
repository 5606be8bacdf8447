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

  // A new entry is younger than every other, live or not; freed entries need
  // no update because the scheduler masks them with their valid bit.
  for (genvar i = 0; i < DEPTH; i++) begin : g_row
    for (genvar j = 0; j < DEPTH; j++) begin : g_col
      if (i == j) begin : g_diag
        assign older[i][j] = 1'b0;
      end else begin : g_cell
        logic older_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            older_q <= 1'b0;
          end else if (insert && insert_idx == IDX_W'(j)) begin
            older_q <= 1'b1;
          end else if (insert && insert_idx == IDX_W'(i)) begin
            older_q <= 1'b0;
          end
        end

        assign older[i][j] = older_q;
      end
    end
  end

endmodule
