// Read tags pushed at RD or MRR issue, and RDQ credits returned
interface vt_rdtag_if
  import vt_pkg::*;
();

  logic      push;
  vt_rdtag_t tag;
  logic      credit_return;

  modport sched(output push, tag, input credit_return);

  modport rdret(input push, tag, output credit_return);

  modport mon(input push, tag, credit_return);

endinterface
