// Register access from the register file to a unit's own registers
interface vt_regbus_if
  import vt_pkg::*;
();

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;

  logic              req;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              ack;
  logic [DATA_W-1:0] rdata;

  modport host(output req, write, addr, wdata, input ack, rdata);

  modport unit(input req, write, addr, wdata, output ack, rdata);

endinterface
