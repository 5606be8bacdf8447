// Register map, field layouts and table entries of the register file
package vt_init_pkg;
  import vt_pkg::*;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  typedef logic [APB_ADDR_W-1:0] vt_reg_addr_t;
  typedef logic [APB_DATA_W-1:0] vt_reg_word_t;

  localparam vt_reg_word_t ID_VALUE = 32'h5654_0100;

  // Control and status, by word index from 0x0000
  typedef enum logic [3:0] {
    CSR_ID            = 4'd0,
    CSR_BUILD         = 4'd1,
    CSR_CTRL          = 4'd2,
    CSR_INIT_CTRL     = 4'd3,
    CSR_STATUS        = 4'd4,
    CSR_INT_STATUS    = 4'd5,
    CSR_INT_ENABLE    = 4'd6,
    CSR_CAPACITY      = 4'd7,
    CSR_TIMING_COMMIT = 4'd8,
    CSR_PHY_CFG       = 4'd9
  } vt_csr_e;
  localparam int unsigned CSR_WORDS = 10;

  // Address blocks, decoded on bits 15:8
  localparam logic [7:0] BLOCK_CSR = 8'h00;
  localparam logic [7:0] BLOCK_TIMING = 8'h01;
  localparam logic [7:0] BLOCK_POLICY = 8'h02;
  localparam logic [7:0] BLOCK_QOS = 8'h04;
  localparam logic [7:0] BLOCK_ECC = 8'h08;
  localparam logic [7:0] BLOCK_ACTGOV = 8'h09;
  localparam logic [7:0] BLOCK_INIT_TABLE = 8'h10;
  localparam logic [7:0] BLOCK_ZQ_TABLE = 8'h11;
  localparam logic [7:0] BLOCK_MRR = 8'h12;

  // Timing set in register order, T_RCD first
  localparam int unsigned TIMING_REGS = 28;
  localparam int unsigned TIMING_CYCLE_FIRST = 26;
  localparam int unsigned TIMING_REG_W = CYC_W;
  typedef logic [TIMING_REGS-1:0][TIMING_REG_W-1:0] vt_timing_regs_t;
  localparam vt_timing_regs_t TIMING_RESET = {
    16'd195,
    16'd780,
    16'd48,
    16'd24,
    16'd45,
    16'd16,
    16'd544,
    16'd24,
    16'd1120,
    16'd416,
    16'd512,
    16'd12,
    16'd16,
    16'd90,
    16'd66,
    16'd32,
    16'd8,
    16'd16,
    16'd8,
    16'd32,
    16'd16,
    16'd8,
    16'd90,
    16'd16,
    16'd167,
    16'd52,
    16'd116,
    16'd52
  };

  // Policy block, by word index from 0x0200
  typedef enum logic [3:0] {
    POL_REF_CFG        = 4'd0,
    POL_ABO_DRAIN      = 4'd1,
    POL_ABO_STUCK      = 4'd2,
    POL_PD_IDLE        = 4'd3,
    POL_SR_IDLE        = 4'd4,
    POL_ADAPT_IDLE     = 4'd5,
    POL_AGE_CAP        = 4'd6,
    POL_WR_AGE_CAP     = 4'd7,
    POL_WATERMARK      = 4'd8,
    POL_SCHED_CFG      = 4'd9,
    POL_EPOCH          = 4'd10,
    POL_ZQ_INTERVAL    = 4'd11,
    POL_SCRUB_INTERVAL = 4'd12,
    POL_CADENCE        = 4'd13,
    POL_SAFE_ACT_CAP   = 4'd14
  } vt_policy_e;
  localparam int unsigned POLICY_REGS = 15;
  typedef logic [POLICY_REGS-1:0][APB_DATA_W-1:0] vt_policy_regs_t;
  localparam vt_policy_regs_t POLICY_MASK = {
    32'h0000_00FF,
    32'h0000_FFFF,
    32'h00FF_FFFF,
    32'h00FF_FFFF,
    32'h00FF_FFFF,
    32'h0000_0F1F,
    32'h0000_3F3F,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_FFFF,
    32'h0000_00FF
  };

  // Patrol-scrub status, by word index from 0x0200: addresses, then passes
  localparam int unsigned SCRUB_STATUS_FIRST = 24;
  localparam int unsigned SCRUB_STATUS_REGS = 4;
  localparam int unsigned SCRUB_PASS_OFFSET = 2;
  // Timing-safe block, by word index from 0x0240, and the slot table at 0x1400
  typedef enum logic [2:0] {
    SAFE_FRAME   = 3'd0,
    SAFE_LEAD    = 3'd1,
    SAFE_REF_WIN = 3'd2,
    SAFE_RFM_WIN = 3'd3,
    SAFE_STATUS  = 3'd4,
    SAFE_ENTRY   = 3'd5,
    SAFE_CLEAR   = 3'd6
  } vt_safe_reg_e;
  localparam logic [7:0] SAFE_WORD_BASE = 8'h40;
  localparam logic [7:0] BLOCK_SAFE_TABLE_LO = 8'h14;
  localparam logic [7:0] BLOCK_SAFE_TABLE_HI = 8'h15;
  localparam int unsigned SAFE_RW_REGS = 4;
  typedef logic [SAFE_RW_REGS-1:0][APB_DATA_W-1:0] vt_safe_rw_t;
  localparam vt_safe_rw_t SAFE_RW_RESET = {32'h0190_0160, 32'h0080_0040, 32'd40, 32'h0011_0005};
  localparam vt_safe_rw_t SAFE_RW_MASK = {32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0000_00FF, 32'h00FF_00FF};
  localparam vt_reg_word_t SAFE_SLOT_MASK = 32'h0000_1737;
  localparam int unsigned SAFE_SLOT_RANK_BIT = 12;
  localparam int unsigned SAFE_STATUS_ERR = 4;

  // Per-port QoS block, by word index from 0x0400 + 0x20 * port
  typedef enum logic [2:0] {
    QOS_QUANTUM    = 3'd0,
    QOS_BYTE_RATE  = 3'd1,
    QOS_BYTE_BURST = 3'd2,
    QOS_ACT_RATE   = 3'd3,
    QOS_ACT_BURST  = 3'd4,
    QOS_QCAP       = 3'd5,
    QOS_ACT_COUNT  = 3'd6,
    QOS_ABO_COST   = 3'd7
  } vt_qos_reg_e;
  localparam int unsigned QOS_RW_REGS = 6;
  typedef logic [QOS_RW_REGS-1:0][APB_DATA_W-1:0] vt_qos_regs_t;
  localparam vt_qos_regs_t QOS_MASK = {
    32'h0000_3F7F, 32'h0000_00FF, 32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_FFFF, 32'h0000_FFFF
  };

  // ECC log block, by word index from 0x0800 + 0x40 * subchannel
  typedef enum logic [3:0] {
    ECC_CE_COUNT   = 4'd0,
    ECC_UE_COUNT   = 4'd1,
    ECC_CE_ADDR    = 4'd2,
    ECC_CE_SYND_LO = 4'd3,
    ECC_CE_SYND_HI = 4'd4,
    ECC_UE_ADDR    = 4'd5,
    ECC_UE_SYND_LO = 4'd6,
    ECC_UE_SYND_HI = 4'd7,
    ECC_CLEAR      = 4'd8
  } vt_ecc_reg_e;
  localparam int unsigned ECC_ADDR_VALID_BIT = 31;

  // ACT governor block, by word index from 0x0900
  typedef enum logic [2:0] {
    GOV_ACTGOV_SEL    = 3'd0,
    GOV_ACTGOV_COUNT  = 3'd1,
    GOV_ABO_MAX_RANK  = 3'd2,
    GOV_ABO_MAX_BANK  = 3'd3,
    GOV_ABO_MAX_CLEAR = 3'd4,
    GOV_ABO_COUNT     = 3'd5
  } vt_gov_reg_e;
  localparam int unsigned ACTGOV_SEL_W = 10;
  localparam int unsigned ABO_MAX_W = 8;
  localparam int unsigned ABO_COUNT_W = 16;

  // ACT throttle: THROTTLE at 0x023C, THROTTLE_RATE of port n at 0x0920 + 4 * n
  localparam logic [5:0] THROTTLE_WORD = 6'h0F;
  localparam logic [2:0] THROTTLE_RATE_GROUP = 3'd1;
  localparam vt_reg_word_t THROTTLE_MASK = 32'h010F_FFFF;
  localparam vt_reg_word_t THROTTLE_RESET = 32'h0102_0480;
  localparam int unsigned THROTTLE_FLOOR = 0;
  localparam int unsigned THROTTLE_STEP = 16;
  localparam int unsigned THROTTLE_EN = 24;
  localparam int unsigned THROTTLE_RATE_W = 16;

  // Bank turns: ROW_TURN at 0x0274
  localparam logic [5:0] ROW_TURN_WORD = 6'h1D;
  localparam vt_reg_word_t ROW_TURN_MASK = 32'h0000_00FF;
  localparam vt_reg_word_t ROW_TURN_RESET = 32'd0;

  // Field masks of the RW control registers
  localparam vt_reg_word_t CTRL_MASK = 32'h0003_73FF;
  localparam vt_reg_word_t CTRL_RESET = 32'h0001_0002;
  localparam vt_reg_word_t PHY_CFG_MASK = 32'h000F_1F0F;
  localparam vt_reg_word_t PHY_CFG_RESET = 32'h0002_0804;
  localparam int unsigned CAPACITY_W = 20;
  localparam int unsigned INIT_CTRL_START_BIT = 0;
  localparam int unsigned INIT_CTRL_ZQ_EN_BIT = 8;
  localparam int unsigned COMMIT_BIT = 0;
  localparam int unsigned CLEAR_BIT = 0;

  // CTRL fields
  localparam int unsigned CTRL_TRAFFIC_EN = 0;
  localparam int unsigned CTRL_HASH_EN = 1;
  localparam int unsigned CTRL_PAGE_POLICY = 2;
  localparam int unsigned CTRL_REFSB_MODE = 4;
  localparam int unsigned CTRL_TIMING_SAFE = 5;
  localparam int unsigned CTRL_PD_EN = 6;
  localparam int unsigned CTRL_SR_EN = 7;
  localparam int unsigned CTRL_SCRUB_EN = 8;
  localparam int unsigned CTRL_LAT_EN = 9;
  localparam int unsigned CTRL_LAT_PORT = 12;
  localparam int unsigned CTRL_RFM_COUNT = 16;

  // PHY_CFG fields
  localparam int unsigned PHY_WRLAT = 0;
  localparam int unsigned PHY_RDLAT = 8;
  localparam int unsigned PHY_ALERT_LAT = 16;

  // Interrupt bits
  typedef enum logic [2:0] {
    INT_ECC_CE      = 3'd0,
    INT_ECC_UE      = 3'd1,
    INT_ABO         = 3'd2,
    INT_ALERT_STUCK = 3'd3,
    INT_INIT_DONE   = 3'd4,
    INT_COMMIT_DONE = 3'd5
  } vt_int_e;
  localparam int unsigned INT_W = 6;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_INIT_BUSY = 1;
  localparam int unsigned STATUS_PHY_READY = 2;
  localparam int unsigned STATUS_DRAM_RESET_N = 3;
  localparam int unsigned STATUS_COMMIT_BUSY = 4;
  localparam int unsigned STATUS_TRAFFIC_ON = 5;
  localparam int unsigned STATUS_ABO_ACTIVE = 8;
  localparam int unsigned STATUS_ALERT_STUCK = 10;
  localparam int unsigned STATUS_PD = 12;
  localparam int unsigned STATUS_SR = 16;

  // Init and ZQ tables
  localparam int unsigned INIT_ENTRIES = 32;
  localparam int unsigned ZQ_ENTRIES = 16;
  localparam int unsigned INIT_ENTRY_W = $clog2(INIT_ENTRIES);
  localparam int unsigned ZQ_ENTRY_W = $clog2(ZQ_ENTRIES);
  localparam int unsigned TABLE_RANK_MASK_W = 2;
  localparam vt_reg_word_t TABLE_WORD0_MASK = 32'h00FF_FF33;
  localparam vt_reg_word_t TABLE_WORD1_MASK = 32'h00FF_FFFF;

  typedef enum logic [1:0] {
    TBL_MRW  = 2'd0,
    TBL_MRR  = 2'd1,
    TBL_WAIT = 2'd2,
    TBL_END  = 2'd3
  } vt_tbl_cmd_e;

  typedef struct packed {
    logic [LONG_CYC_W-1:0]        wait_cyc;
    logic [MR_DATA_W-1:0]         op;
    logic [MR_ADDR_W-1:0]         ma;
    logic [TABLE_RANK_MASK_W-1:0] rank_mask;
    vt_tbl_cmd_e                  cmd;
  } vt_tbl_entry_t;

  typedef logic [1:0][APB_DATA_W-1:0] vt_tbl_words_t;

  function automatic vt_tbl_entry_t table_entry(vt_tbl_words_t words);
    vt_tbl_entry_t entry;
    entry.cmd       = vt_tbl_cmd_e'(words[0][1:0]);
    entry.rank_mask = words[0][5:4];
    entry.ma        = words[0][15:8];
    entry.op        = words[0][23:16];
    entry.wait_cyc  = words[1][LONG_CYC_W-1:0];
    return entry;
  endfunction

  // MRR_DATA fields
  typedef struct packed {
    logic                    valid;
    logic [14:0]             zero;
    logic                    zq_table;
    logic                    subch;
    logic                    rank;
    logic [INIT_ENTRY_W-1:0] entry;
    logic [MR_DATA_W-1:0]    data;
  } vt_mrr_data_t;

endpackage
