// Decoded-line events for the ECC error log
interface vt_eccev_if
  import vt_pkg::*;
();

  logic                  valid;
  vt_ecc_status_e        status;
  logic [SYNDROME_W-1:0] syndrome;
  logic [SUBCH_W-1:0]    subch;
  vt_line_addr_t         addr;
  vt_rdtag_kind_e        kind;

  modport rdret(output valid, status, syndrome, subch, addr, kind);

  modport log(input valid, status, syndrome, subch, addr, kind);

endinterface
