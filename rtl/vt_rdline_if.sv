// A read line after ECC decode, in RD issue order
interface vt_rdline_if
  import vt_pkg::*;
();

  logic                  valid;
  logic [LINE_W-1:0]     data;
  vt_ecc_status_e        status;
  logic [SYNDROME_W-1:0] syndrome;

  // Uncorrected rd_data[7:0] of the same line, for MRR (its ECC lanes are not a codeword)
  logic [MR_DATA_W-1:0]  mrr_data;

  modport ecc(output valid, data, status, syndrome, mrr_data);

  modport rdret(input valid, data, status, syndrome, mrr_data);

endinterface
