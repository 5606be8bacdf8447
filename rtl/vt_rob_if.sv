// Reorder-buffer slot allocation and R-beat descriptors of one port
interface vt_rob_if
  import vt_pkg::*;
();

  // One descriptor per line, in AR order
  logic                   alloc_valid;
  logic                   alloc_ready;
  logic [ROB_IDX_W-1:0]   alloc_slot;
  logic [AXI_ID_W-1:0]    alloc_id;
  logic                   alloc_decerr;
  logic [LINE_OFFSET_W-1:0] alloc_offset;
  logic [AXI_SIZE_W-1:0]  alloc_size;
  logic [LINE_OFFSET_W:0] alloc_beats;
  logic                   alloc_last;

  modport port(output alloc_valid, alloc_id, alloc_decerr, alloc_offset, alloc_size, alloc_beats, alloc_last, input alloc_ready, alloc_slot);

  modport rdret(input alloc_valid, alloc_id, alloc_decerr, alloc_offset, alloc_size, alloc_beats, alloc_last, output alloc_ready, alloc_slot);

endinterface
