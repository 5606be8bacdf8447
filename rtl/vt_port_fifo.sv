// Small flop FIFO for the port's line and address queues
module vt_port_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] head,
    output logic             not_empty,
    output logic             full
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] entries;
  logic [INDEX_W:0] write_ptr;
  logic [INDEX_W:0] read_ptr;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;

  assign write_index = write_ptr[INDEX_W-1:0];
  assign read_index = read_ptr[INDEX_W-1:0];
  assign not_empty = write_ptr != read_ptr;
  assign full = (write_index == read_index) && (write_ptr[INDEX_W] != read_ptr[INDEX_W]);
  assign head = entries[read_index];

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) entries[write_index] <= push_data;
  end

endmodule
