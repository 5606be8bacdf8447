// A read line after ECC decode, in RD issue order
interface vt_rdline_if
  import vt_pkg::*;
();

  logic                  valid;
  logic [LINE_W-1:0]     data;
  vt_ecc_status_e        status;
  logic [SYNDROME_W-1:0] syndrome;

  modport ecc(output valid, data, status, syndrome);

  modport rdret(input valid, data, status, syndrome);

endinterface
