// Corrected RMW read data back to the write queue
interface vt_merge_if
  import vt_pkg::*;
();

  logic                valid;
  logic [WQ_IDX_W-1:0] wq_idx;
  logic [LINE_W-1:0]   data;
  vt_ecc_status_e      status;

  modport rdret(output valid, wq_idx, data, status);

  modport txq(input valid, wq_idx, data, status);

endinterface
