// Shared types, widths and build constants
package vt_pkg;

  // AXI ports
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_MAX_READS = 32;
  localparam int unsigned AXI_MAX_WRITES = 16;

  typedef enum logic [AXI_BURST_W-1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } vt_burst_e;

  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } vt_resp_e;

  // Lines and bursts
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned LINE_OFFSET_W = $clog2(LINE_BYTES);
  localparam int unsigned ECC_LANE_W = 128;
  localparam int unsigned CODEWORDS = 8;
  localparam int unsigned CODEWORD_DATA_W = 64;
  localparam int unsigned CODEWORD_CHECK_W = 8;
  localparam int unsigned SYNDROME_W = CODEWORDS * CODEWORD_CHECK_W;

  // Build limits; the builds set the actual counts by parameter
  localparam int unsigned MAX_PORTS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned SUBCH_W = 1;
  localparam int unsigned MAX_SUBCH = 2;
  localparam int unsigned MAX_RANKS = 2;
  localparam int unsigned RANK_W = 1;
  localparam int unsigned BG_W = 3;
  localparam int unsigned BA_W = 2;
  localparam int unsigned BANK_W = BG_W + BA_W;
  localparam int unsigned BANKS_PER_RANK = 1 << BANK_W;
  localparam int unsigned BANK_GROUPS = 1 << BG_W;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned COL_W = 6;
  localparam int unsigned COL_ADDR_W = 8;
  localparam int unsigned MR_ADDR_W = 8;
  localparam int unsigned MR_DATA_W = 8;

  localparam int unsigned MAX_RQ = 64;
  localparam int unsigned MAX_WQ = 32;
  localparam int unsigned MAX_ROB = 64;
  localparam int unsigned RQ_IDX_W = $clog2(MAX_RQ);
  localparam int unsigned WQ_IDX_W = $clog2(MAX_WQ);
  localparam int unsigned ROB_IDX_W = $clog2(MAX_ROB);
  localparam int unsigned WTAG_W = $clog2(AXI_MAX_WRITES);
  localparam int unsigned TAG_W = ROB_IDX_W;
  localparam int unsigned RDQ_DEPTH = 16;

  // DRAM clock phases per controller cycle
  localparam int unsigned PHASES = 8;
  localparam int unsigned PHASE_W = $clog2(PHASES);

  // Timing register widths (tCK, controller cycles)
  localparam int unsigned TCK_W = 12;
  localparam int unsigned CYC_W = 16;
  localparam int unsigned LONG_CYC_W = 24;

  // Line address inside one subchannel
  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } vt_line_addr_t;

  localparam int unsigned LINE_ADDR_W = $bits(vt_line_addr_t);

  // Line request from a port (or the scrubber) to a subchannel queue
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic              write;
    logic              partial;
    logic              scrub;
    logic              lat_class;
    vt_line_addr_t     addr;
    logic [TAG_W-1:0]  tag;
  } vt_req_t;

  // Command-slot encodings
  typedef enum logic [3:0] {
    ROW_ACT   = 4'd0,
    ROW_PRE   = 4'd1,
    ROW_PREAB = 4'd2,
    ROW_REFAB = 4'd3,
    ROW_REFSB = 4'd4,
    ROW_RFMAB = 4'd5,
    ROW_MRW   = 4'd6,
    ROW_PDE   = 4'd7,
    ROW_PDX   = 4'd8,
    ROW_SRE   = 4'd9,
    ROW_SRX   = 4'd10
  } vt_row_cmd_e;

  typedef enum logic [1:0] {
    COL_RD  = 2'd0,
    COL_WR  = 2'd1,
    COL_MRR = 2'd2
  } vt_col_cmd_e;

  typedef struct packed {
    logic              valid;
    vt_row_cmd_e       cmd;
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   bank;
    logic [ROW_W-1:0]  addr;
    logic [PHASE_W-1:0] phase;
  } vt_row_slot_t;

  typedef struct packed {
    logic                  valid;
    vt_col_cmd_e           cmd;
    logic [RANK_W-1:0]     rank;
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       bank;
    logic [COL_ADDR_W-1:0] addr;
    logic [PHASE_W-1:0]    phase;
  } vt_col_slot_t;

  // Two-tCK commands occupy the CA bus for two phases
  function automatic logic row_cmd_is_long(vt_row_cmd_e cmd);
    return cmd == ROW_ACT || cmd == ROW_MRW;
  endfunction

  // Maintenance request into the row or column slot
  typedef enum logic [1:0] {
    MAINT_ROW = 2'd0,
    MAINT_COL = 2'd1
  } vt_maint_slot_e;

  typedef struct packed {
    logic                   valid;
    vt_maint_slot_e         slot;
    vt_row_cmd_e            row_cmd;
    vt_col_cmd_e            col_cmd;
    logic [RANK_W-1:0]      rank;
    logic [BG_W-1:0]        bg;
    logic [BA_W-1:0]        bank;
    logic [MR_ADDR_W-1:0]   mr_addr;
    logic [MR_DATA_W-1:0]   mr_data;
  } vt_maint_req_t;

  // Read return routing
  typedef enum logic [1:0] {
    RDTAG_PORT  = 2'd0,
    RDTAG_RMW   = 2'd1,
    RDTAG_SCRUB = 2'd2,
    RDTAG_MRR   = 2'd3
  } vt_rdtag_kind_e;

  typedef struct packed {
    vt_rdtag_kind_e    kind;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    vt_line_addr_t     addr;
  } vt_rdtag_t;

  typedef enum logic [1:0] {
    ECC_CLEAN     = 2'd0,
    ECC_CORRECTED = 2'd1,
    ECC_UNCORR    = 2'd2
  } vt_ecc_status_e;

  // Page policy
  typedef enum logic [1:0] {
    PAGE_OPEN     = 2'd0,
    PAGE_CLOSED   = 2'd1,
    PAGE_ADAPTIVE = 2'd2
  } vt_page_policy_e;

  // Timing set, all in tCK unless the name ends in _cyc
  typedef struct packed {
    logic [TCK_W-1:0] t_rcd;
    logic [TCK_W-1:0] t_rp;
    logic [TCK_W-1:0] t_ras;
    logic [TCK_W-1:0] t_rc;
    logic [TCK_W-1:0] t_rtp;
    logic [TCK_W-1:0] t_wrp;
    logic [TCK_W-1:0] t_rrd_s;
    logic [TCK_W-1:0] t_rrd_l;
    logic [TCK_W-1:0] t_faw;
    logic [TCK_W-1:0] t_ccd_s_rd;
    logic [TCK_W-1:0] t_ccd_l_rd;
    logic [TCK_W-1:0] t_ccd_s_wr;
    logic [TCK_W-1:0] t_ccd_l_wr;
    logic [TCK_W-1:0] t_wtr_s;
    logic [TCK_W-1:0] t_wtr_l;
    logic [TCK_W-1:0] t_rtw;
    logic [TCK_W-1:0] t_rank;
    logic [TCK_W-1:0] t_rfc;
    logic [TCK_W-1:0] t_rfcsb;
    logic [TCK_W-1:0] t_rfm;
    logic [TCK_W-1:0] t_xp;
    logic [TCK_W-1:0] t_xs;
    logic [TCK_W-1:0] t_mrw;
    logic [TCK_W-1:0] t_mrd;
    logic [TCK_W-1:0] t_pd;
    logic [TCK_W-1:0] t_csr;
    logic [CYC_W-1:0] t_refi_cyc;
    logic [CYC_W-1:0] t_refisb_cyc;
  } vt_timing_t;

  // Per-port QoS settings
  typedef struct packed {
    logic [15:0] quantum;
    logic [15:0] byte_rate;
    logic [15:0] byte_burst;
    logic [15:0] act_rate;
    logic [7:0]  act_burst;
    logic [6:0]  rq_cap;
    logic [5:0]  wq_cap;
  } vt_qos_port_cfg_t;

  // Timing-safe mode
  localparam int unsigned SAFE_SLOTS = 128;
  localparam int unsigned SAFE_SLOT_W = $clog2(SAFE_SLOTS);

  typedef enum logic [1:0] {
    SAFE_OFF      = 2'd0,
    SAFE_ENTERING = 2'd1,
    SAFE_ON       = 2'd2,
    SAFE_LEAVING  = 2'd3
  } vt_safe_state_e;

  typedef enum logic [1:0] {
    SLOT_IDLE  = 2'd0,
    SLOT_READ  = 2'd1,
    SLOT_WRITE = 2'd2,
    SLOT_NONE  = 2'd3
  } vt_slot_dir_e;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    vt_slot_dir_e      dir;
    logic [PORT_W-1:0] owner;
  } vt_safe_slot_t;

  typedef struct packed {
    logic [7:0]                       slot_len;
    logic [7:0]                       frame_slots;
    logic [7:0]                       lead;
    logic [CYC_W-1:0]                 ref_offset;
    logic [CYC_W-1:0]                 ref_len;
    logic [CYC_W-1:0]                 rfm_offset;
    logic [CYC_W-1:0]                 rfm_len;
    vt_safe_slot_t [SAFE_SLOTS-1:0]   slot;
  } vt_safe_cfg_t;

  typedef struct packed {
    vt_safe_state_e       state;
    logic [MAX_SUBCH-1:0] config_err;
    logic [LONG_CYC_W-1:0] entry_cyc;
  } vt_safe_status_t;

  // Configuration from the register file to every unit
  typedef struct packed {
    vt_timing_t                    timing;
    logic                          traffic_en;
    logic                          hash_en;
    vt_page_policy_e               page_policy;
    logic                          refsb_mode;
    logic                          timing_safe;
    logic                          pd_en;
    logic                          sr_en;
    logic                          scrub_en;
    logic                          lat_en;
    logic [PORT_W-1:0]             lat_port;
    logic [1:0]                    rfm_count;
    logic [AXI_ADDR_W-1:20]        capacity_mb;
    logic [3:0]                    phy_wrlat;
    logic [4:0]                    phy_rdlat;
    logic [3:0]                    alert_lat;
    logic [3:0]                    ref_postpone;
    logic [3:0]                    ref_pullin;
    logic [CYC_W-1:0]              abo_drain_cyc;
    logic [CYC_W-1:0]              abo_stuck_cyc;
    logic [CYC_W-1:0]              pd_idle_cyc;
    logic [CYC_W-1:0]              sr_idle_cyc;
    logic [CYC_W-1:0]              adapt_idle_cyc;
    logic [CYC_W-1:0]              age_cap_cyc;
    logic [CYC_W-1:0]              wr_age_cap_cyc;
    logic [5:0]                    wm_high;
    logic [5:0]                    wm_low;
    logic [4:0]                    rank_switch;
    logic [7:0]                    row_turn;
    logic [3:0]                    lat_reserve;
    logic [LONG_CYC_W-1:0]         epoch_cyc;
    logic [LONG_CYC_W-1:0]         zq_interval_cyc;
    logic [LONG_CYC_W-1:0]         scrub_interval_cyc;
    logic [CYC_W-1:0]              cadence_cyc;
    logic [7:0]                    safe_act_cap;
    // ACT throttle (THROTTLE)
    logic [15:0]                   throttle_floor;
    logic [3:0]                    throttle_step;
    logic                          throttle_en;
    vt_safe_cfg_t                  safe;
    vt_qos_port_cfg_t [MAX_PORTS-1:0] port;
  } vt_cfg_t;

  // Event counters and state reported to the register file
  typedef struct packed {
    logic [MAX_RANKS-1:0] pd_state;
    logic [MAX_RANKS-1:0] sr_state;
    logic                 abo_active;
    logic                 alert_stuck;
    logic [3:0]           ref_debt_r0;
    logic [3:0]           ref_debt_r1;
  } vt_subch_status_t;


endpackage
