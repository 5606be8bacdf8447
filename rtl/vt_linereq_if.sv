// Line requests from one port to the admission arbiter
interface vt_linereq_if
  import vt_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2
);

  logic [NUM_SUBCH-1:0]                 rd_valid;
  logic [NUM_SUBCH-1:0]                 rd_ready;
  vt_req_t [NUM_SUBCH-1:0]              rd_req;

  logic [NUM_SUBCH-1:0]                 wr_valid;
  logic [NUM_SUBCH-1:0]                 wr_ready;
  vt_req_t [NUM_SUBCH-1:0]              wr_req;
  logic [NUM_SUBCH-1:0][LINE_W-1:0]     wr_data;
  logic [NUM_SUBCH-1:0][LINE_BYTES-1:0] wr_strb;

  modport port(output rd_valid, rd_req, wr_valid, wr_req, wr_data, wr_strb, input rd_ready, wr_ready);

  modport qos(input rd_valid, rd_req, wr_valid, wr_req, wr_data, wr_strb, output rd_ready, wr_ready);

  modport mon(input rd_valid, rd_req, rd_ready, wr_valid, wr_req, wr_data, wr_strb, wr_ready);

endinterface
