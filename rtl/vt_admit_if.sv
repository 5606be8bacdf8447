// Admission into one subchannel's queues, and their occupancy
interface vt_admit_if
  import vt_pkg::*;
();

  // Admitted request, one per cycle; the queue never refuses it
  logic                  valid;
  vt_req_t               req;
  logic [LINE_W-1:0]     data;
  logic [LINE_BYTES-1:0] strb;

  // Free entries, registered, counting every insert and every reported release before this cycle
  logic [RQ_IDX_W:0]     rq_free;
  logic [WQ_IDX_W:0]     wq_free;

  // Entry releases, at most one per queue and cycle, reported the cycle after the entry is freed
  logic                  rq_release;
  logic [PORT_W-1:0]     rq_release_port;
  logic                  wq_release;
  logic [PORT_W-1:0]     wq_release_port;
  logic                  wq_release_scrub;

  modport qos(output valid, req, data, strb, input rq_free, wq_free, rq_release, rq_release_port, wq_release, wq_release_port, wq_release_scrub);

  modport txq(input valid, req, data, strb, output rq_free, wq_free, rq_release, rq_release_port, wq_release, wq_release_port, wq_release_scrub);

  modport mon(input valid, req, data, strb, rq_free, wq_free, rq_release, rq_release_port, wq_release, wq_release_port, wq_release_scrub);

endinterface
