// Partial-write commit or drop, back to the port's write tracker
interface vt_wcommit_if
  import vt_pkg::*;
();

  logic              valid;
  logic [PORT_W-1:0] port;
  logic [TAG_W-1:0]  tag;
  logic              err;

  modport txq(output valid, port, tag, err);

  modport tracker(input valid, port, tag, err);

endinterface
