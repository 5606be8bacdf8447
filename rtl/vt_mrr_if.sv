// Mode-register read data back to the table sequencer
interface vt_mrr_if
  import vt_pkg::*;
();

  logic                 valid;
  logic [TAG_W-1:0]     tag;
  logic [MR_DATA_W-1:0] data;

  modport rdret(output valid, tag, data);

  modport init(input valid, tag, data);

endinterface
