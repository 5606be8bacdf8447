// Register file behind the APB bridge, in the clk domain.
// An access is decoded in one cycle and performed in the next: writes land in
// the field flops, reads are muxed into a registered reply with PSLVERR for
// holes in the map. It also builds cfg from the live registers, collects the
// interrupt sources and holds any access while the ACT governor settles after
// a change of ACTGOV_SEL.
module vt_regfile
  import vt_pkg::*;
  import vt_init_pkg::*;
  import vt_ecc_pkg::*;
#(
    parameter int unsigned NUM_PORTS      = 8,
    parameter int unsigned NUM_SUBCH      = 2,
    parameter int unsigned NUM_RANKS      = 2,
    parameter int unsigned RQ_DEPTH       = 64,
    parameter int unsigned WQ_DEPTH       = 32,
    parameter int unsigned ROB_DEPTH      = 64,
    parameter int unsigned ACTGOV_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,

    // Access from the bridge
    input  logic                          reg_req,
    input  logic                          reg_write,
    input  vt_reg_addr_t                  reg_addr,
    input  vt_reg_word_t                  reg_wdata,
    input  logic         [APB_STRB_W-1:0] reg_strb,
    output logic                          reg_ack,
    output vt_reg_word_t                  reg_rdata,
    output logic                          reg_err,

    output vt_cfg_t cfg,
    output logic    irq,

    // Table sequencer
    output logic                             init_start,
    output logic                             zq_en,
    output vt_tbl_entry_t [INIT_ENTRIES-1:0] init_table,
    output vt_tbl_entry_t [  ZQ_ENTRIES-1:0] zq_table,
    input  logic                             init_busy,
    input  logic                             init_done,
    input  logic                             init_done_event,
    input  logic                             dram_reset_n,
    input  logic                             phy_ready,
    input  vt_mrr_data_t                     mrr_data,

    // Timing commit
    output logic       commit_start,
    input  logic       commit_busy,
    input  logic       commit_apply,
    input  logic       commit_done,
    output vt_timing_t timing_next,

    // Unit status
    input vt_subch_status_t [NUM_SUBCH-1:0] subch_status,

    input  logic          [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ecc_ce_count,
    input  logic          [NUM_SUBCH-1:0][ECC_COUNT_W-1:0] ecc_ue_count,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ce_valid,
    input  vt_line_addr_t [NUM_SUBCH-1:0]                  ecc_ce_addr,
    input  logic          [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ecc_ce_syndrome,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ue_valid,
    input  vt_line_addr_t [NUM_SUBCH-1:0]                  ecc_ue_addr,
    input  logic          [NUM_SUBCH-1:0][ SYNDROME_W-1:0] ecc_ue_syndrome,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ce_irq,
    input  logic          [NUM_SUBCH-1:0]                  ecc_ue_irq,
    output logic          [NUM_SUBCH-1:0]                  ecc_clear,

    input logic [NUM_SUBCH-1:0][APB_DATA_W-1:0] scrub_addr,
    input logic [NUM_SUBCH-1:0][APB_DATA_W-1:0] scrub_passes,

    input logic [NUM_PORTS-1:0][APB_DATA_W-1:0] qos_act_count,
    input logic [NUM_PORTS-1:0][APB_DATA_W-1:0] qos_abo_cost,
    input logic [NUM_PORTS-1:0][THROTTLE_RATE_W-1:0] throttle_rate,

    output logic         [ACTGOV_SEL_W-1:0]                                 actgov_sel,
    input  vt_reg_word_t                                                    actgov_count,
    input  logic         [   NUM_SUBCH-1:0][  NUM_RANKS-1:0][ABO_MAX_W-1:0] abo_max_rank,
    input  logic         [   NUM_SUBCH-1:0][  NUM_RANKS-1:0][ABO_MAX_W-1:0] abo_max_bank,
    input  logic         [   NUM_SUBCH-1:0][ABO_COUNT_W-1:0]                abo_count,
    output logic                                                            abo_max_clear,

    input logic [NUM_SUBCH-1:0] abo_event,
    input logic [NUM_SUBCH-1:0] alert_stuck_event,

    // Timing-safe mode
    input  vt_safe_status_t safe_status,
    output logic            safe_err_clear
);

  // Build constants
  localparam int unsigned PORT_FIELD_W = 4;
  localparam int unsigned SUBCH_FIELD_W = 2;
  localparam int unsigned RANK_FIELD_W = 2;
  localparam int unsigned DEPTH_FIELD_W = 8;
  localparam vt_reg_word_t BUILD_VALUE = {
    DEPTH_FIELD_W'(ROB_DEPTH),
    DEPTH_FIELD_W'(WQ_DEPTH),
    DEPTH_FIELD_W'(RQ_DEPTH),
    RANK_FIELD_W'(NUM_RANKS),
    SUBCH_FIELD_W'(NUM_SUBCH),
    PORT_FIELD_W'(NUM_PORTS)
  };
  localparam longint unsigned MIB = 1 << 20;
  localparam longint unsigned RANK_BYTES =
      longint'(BANKS_PER_RANK) * (longint'(1) << ROW_W) * (longint'(1) << COL_W) * LINE_BYTES;
  localparam logic [CAPACITY_W-1:0] BUILD_CAPACITY_MB =
      CAPACITY_W'(NUM_SUBCH * NUM_RANKS * (RANK_BYTES / MIB));
  localparam int unsigned WM_QUARTERS = 4;
  localparam int unsigned WM_HIGH_QUARTERS = 3;
  localparam int unsigned WM_LOW_SHIFT = 8;
  localparam vt_reg_word_t WATERMARK_RESET =
      APB_DATA_W'((WQ_DEPTH / WM_QUARTERS) << WM_LOW_SHIFT) |
      APB_DATA_W'(WQ_DEPTH * WM_HIGH_QUARTERS / WM_QUARTERS);
  localparam int unsigned QCAP_WQ_SHIFT = 8;
  localparam vt_reg_word_t QCAP_RESET =
      APB_DATA_W'(WQ_DEPTH << QCAP_WQ_SHIFT) | APB_DATA_W'(RQ_DEPTH);
  localparam int unsigned SETTLE_W = $clog2(ACTGOV_LATENCY + 1);

  function automatic vt_policy_regs_t policy_reset();
    vt_policy_regs_t regs;
    regs                     = '0;
    regs[POL_REF_CFG]        = 32'h88;
    regs[POL_ABO_DRAIN]      = 32'd8;
    regs[POL_ABO_STUCK]      = 32'd4096;
    regs[POL_PD_IDLE]        = 32'd64;
    regs[POL_SR_IDLE]        = 32'd8192;
    regs[POL_ADAPT_IDLE]     = 32'd32;
    regs[POL_AGE_CAP]        = 32'd512;
    regs[POL_WR_AGE_CAP]     = 32'd1024;
    regs[POL_WATERMARK]      = WATERMARK_RESET;
    regs[POL_SCHED_CFG]      = 32'h410;
    regs[POL_EPOCH]          = 32'd4096;
    regs[POL_ZQ_INTERVAL]    = 32'd262144;
    regs[POL_SCRUB_INTERVAL] = 32'd4096;
    regs[POL_CADENCE]        = 32'd1560;
    regs[POL_SAFE_ACT_CAP]   = 32'd8;
    return regs;
  endfunction

  function automatic vt_qos_regs_t qos_reset();
    vt_qos_regs_t regs;
    regs                 = '0;
    regs[QOS_QUANTUM]    = 32'd256;
    regs[QOS_BYTE_RATE]  = 32'h2000;
    regs[QOS_BYTE_BURST] = 32'd4096;
    regs[QOS_ACT_RATE]   = 32'hFFFF;
    regs[QOS_ACT_BURST]  = 32'd32;
    regs[QOS_QCAP]       = QCAP_RESET;
    return regs;
  endfunction

  localparam vt_policy_regs_t POLICY_RESET = policy_reset();
  localparam vt_qos_regs_t QOS_RESET = qos_reset();

  function automatic vt_reg_word_t masked_write(vt_reg_word_t old, vt_reg_word_t data,
                                                vt_reg_word_t byte_mask, vt_reg_word_t field_mask);
    vt_reg_word_t mask;
    mask = byte_mask & field_mask;
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic vt_qos_port_cfg_t qos_cfg(vt_qos_regs_t regs);
    vt_qos_port_cfg_t port;
    port.quantum    = regs[QOS_QUANTUM][15:0];
    port.byte_rate  = regs[QOS_BYTE_RATE][15:0];
    port.byte_burst = regs[QOS_BYTE_BURST][15:0];
    port.act_rate   = regs[QOS_ACT_RATE][15:0];
    port.act_burst  = regs[QOS_ACT_BURST][7:0];
    port.rq_cap     = regs[QOS_QCAP][6:0];
    port.wq_cap     = regs[QOS_QCAP][13:8];
    return port;
  endfunction

  function automatic vt_timing_t timing_cfg(vt_timing_regs_t regs);
    vt_timing_t timing;
    timing.t_rcd        = regs[0][TCK_W-1:0];
    timing.t_rp         = regs[1][TCK_W-1:0];
    timing.t_ras        = regs[2][TCK_W-1:0];
    timing.t_rc         = regs[3][TCK_W-1:0];
    timing.t_rtp        = regs[4][TCK_W-1:0];
    timing.t_wrp        = regs[5][TCK_W-1:0];
    timing.t_rrd_s      = regs[6][TCK_W-1:0];
    timing.t_rrd_l      = regs[7][TCK_W-1:0];
    timing.t_faw        = regs[8][TCK_W-1:0];
    timing.t_ccd_s_rd   = regs[9][TCK_W-1:0];
    timing.t_ccd_l_rd   = regs[10][TCK_W-1:0];
    timing.t_ccd_s_wr   = regs[11][TCK_W-1:0];
    timing.t_ccd_l_wr   = regs[12][TCK_W-1:0];
    timing.t_wtr_s      = regs[13][TCK_W-1:0];
    timing.t_wtr_l      = regs[14][TCK_W-1:0];
    timing.t_rtw        = regs[15][TCK_W-1:0];
    timing.t_rank       = regs[16][TCK_W-1:0];
    timing.t_rfc        = regs[17][TCK_W-1:0];
    timing.t_rfcsb      = regs[18][TCK_W-1:0];
    timing.t_rfm        = regs[19][TCK_W-1:0];
    timing.t_xp         = regs[20][TCK_W-1:0];
    timing.t_xs         = regs[21][TCK_W-1:0];
    timing.t_mrw        = regs[22][TCK_W-1:0];
    timing.t_mrd        = regs[23][TCK_W-1:0];
    timing.t_pd         = regs[24][TCK_W-1:0];
    timing.t_csr        = regs[25][TCK_W-1:0];
    timing.t_refi_cyc   = regs[26][CYC_W-1:0];
    timing.t_refisb_cyc = regs[27][CYC_W-1:0];
    return timing;
  endfunction

  // Access launch, held while the ACT governor settles
  logic                pending_q;
  logic [SETTLE_W-1:0] settle_q;
  logic                launch;

  assign launch = pending_q && settle_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= reg_req || (pending_q && !launch);
    end
  end

  // Decode
  typedef struct packed {
    logic       csr;
    logic       timing;
    logic       policy;
    logic       qos;
    logic       ecc;
    logic       gov;
    logic       init_table;
    logic       zq_table;
    logic       mrr;
    logic       scrub;
    logic       throttle;
    logic       throttle_rate;
    logic       row_turn;
    logic [5:0] word;
    logic [2:0] port;
    logic [1:0] subch;
  } decode_t;

  decode_t            dec;
  decode_t            dec_q;
  logic               dec_valid_q;
  logic         [7:0] block;
  logic         [5:0] word;
  vt_reg_word_t       byte_mask;

  assign block = reg_addr[15:8];
  assign word  = reg_addr[7:2];

  // Byte lanes within a word are selected by PSTRB only
  // verilator lint_off UNUSEDSIGNAL
  logic unused_addr_low;
  assign unused_addr_low = ^reg_addr[1:0];
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    dec = '0;
    dec.word = word;
    dec.port = reg_addr[7:5];
    dec.subch = reg_addr[7:6];
    dec.csr = block == BLOCK_CSR && 32'(word) < CSR_WORDS;
    dec.timing = block == BLOCK_TIMING && 32'(word) < TIMING_REGS;
    dec.policy = block == BLOCK_POLICY && 32'(word) < POLICY_REGS;
    dec.qos = block == BLOCK_QOS && 32'(reg_addr[7:5]) < NUM_PORTS;
    dec.ecc = block == BLOCK_ECC && 32'(reg_addr[7:6]) < NUM_SUBCH && reg_addr[5:2] <= ECC_CLEAR;
    dec.gov = block == BLOCK_ACTGOV && word <= 6'(GOV_ABO_COUNT);
    dec.init_table = block == BLOCK_INIT_TABLE;
    dec.zq_table = block == BLOCK_ZQ_TABLE && 32'(reg_addr[7:3]) < ZQ_ENTRIES;
    dec.mrr = block == BLOCK_MRR && word == '0;
    dec.scrub = block == BLOCK_POLICY && 32'(word) >= SCRUB_STATUS_FIRST
        && 32'(word) < SCRUB_STATUS_FIRST + SCRUB_STATUS_REGS;
    dec.throttle = block == BLOCK_POLICY && word == THROTTLE_WORD;
    dec.throttle_rate = block == BLOCK_ACTGOV && word[5:3] == THROTTLE_RATE_GROUP &&
        32'(word[2:0]) < NUM_PORTS;
    dec.row_turn = block == BLOCK_POLICY && word == ROW_TURN_WORD;
  end

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_W; b++) begin
      byte_mask[b*8+:8] = {8{reg_strb[b]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= launch;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      dec_q <= dec;
    end
  end

  // Write strobes
  logic    wr;
  logic    wr_csr;
  vt_csr_e csr_index;
  logic    set_bit;
  logic    set_bit_strobe;

  assign wr             = dec_valid_q && reg_write;
  assign wr_csr         = wr && dec_q.csr;
  assign csr_index      = vt_csr_e'(dec_q.word[3:0]);
  assign set_bit_strobe = reg_strb[0];
  assign set_bit        = set_bit_strobe && reg_wdata[CLEAR_BIT];

  // Control registers
  vt_reg_word_t                  ctrl_q;
  vt_reg_word_t                  phy_cfg_q;
  logic         [     INT_W-1:0] int_status_q;
  logic         [     INT_W-1:0] int_enable_q;
  logic         [CAPACITY_W-1:0] capacity_q;
  logic         [CAPACITY_W-1:0] capacity_cfg_q;
  logic                          zq_en_q;
  logic         [     INT_W-1:0] int_events;
  logic         [     INT_W-1:0] int_clear;

  always_comb begin
    int_events                  = '0;
    int_events[INT_ECC_CE]      = |ecc_ce_irq;
    int_events[INT_ECC_UE]      = |ecc_ue_irq;
    int_events[INT_ABO]         = |abo_event;
    int_events[INT_ALERT_STUCK] = |alert_stuck_event;
    int_events[INT_INIT_DONE]   = init_done_event;
    int_events[INT_COMMIT_DONE] = commit_done;
    int_clear                   = '0;
    if (wr_csr && csr_index == CSR_INT_STATUS) begin
      int_clear = reg_wdata[INT_W-1:0] & byte_mask[INT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q         <= CTRL_RESET;
      phy_cfg_q      <= PHY_CFG_RESET;
      int_status_q   <= '0;
      int_enable_q   <= '0;
      capacity_q     <= BUILD_CAPACITY_MB;
      capacity_cfg_q <= BUILD_CAPACITY_MB;
      zq_en_q        <= 1'b0;
      irq            <= 1'b0;
    end else begin
      if (wr_csr) begin
        unique case (csr_index)
          CSR_CTRL: ctrl_q <= masked_write(ctrl_q, reg_wdata, byte_mask, CTRL_MASK);
          CSR_PHY_CFG: phy_cfg_q <= masked_write(phy_cfg_q, reg_wdata, byte_mask, PHY_CFG_MASK);
          CSR_INT_ENABLE: begin
            int_enable_q <= (int_enable_q & ~byte_mask[INT_W-1:0])
                          | (reg_wdata[INT_W-1:0] & byte_mask[INT_W-1:0]);
          end
          CSR_CAPACITY: begin
            capacity_q <= (capacity_q & ~byte_mask[CAPACITY_W-1:0])
                        | (reg_wdata[CAPACITY_W-1:0] & byte_mask[CAPACITY_W-1:0]);
          end
          CSR_INIT_CTRL: begin
            if (reg_strb[INIT_CTRL_ZQ_EN_BIT/8]) begin
              zq_en_q <= reg_wdata[INIT_CTRL_ZQ_EN_BIT];
            end
          end
          default: ;
        endcase
      end
      int_status_q   <= (int_status_q & ~int_clear) | int_events;
      capacity_cfg_q <= capacity_q > BUILD_CAPACITY_MB ? BUILD_CAPACITY_MB : capacity_q;
      irq            <= |(int_status_q & int_enable_q);
    end
  end

  // Action bits, one-cycle pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_start    <= 1'b0;
      commit_start  <= 1'b0;
      abo_max_clear <= 1'b0;
      ecc_clear     <= '0;
    end else begin
      init_start    <= wr_csr && csr_index == CSR_INIT_CTRL && set_bit;
      commit_start  <= wr_csr && csr_index == CSR_TIMING_COMMIT && set_bit;
      abo_max_clear <= wr && dec_q.gov && dec_q.word[2:0] == GOV_ABO_MAX_CLEAR && set_bit;
      for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
        ecc_clear[k] <= wr && dec_q.ecc && 32'(dec_q.subch) == k
                     && dec_q.word[3:0] == ECC_CLEAR && set_bit;
      end
    end
  end

  // ACT governor select and its settling time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      actgov_sel <= '0;
      settle_q   <= '0;
    end else begin
      if (wr && dec_q.gov && dec_q.word[2:0] == GOV_ACTGOV_SEL) begin
        actgov_sel <= (actgov_sel & ~byte_mask[ACTGOV_SEL_W-1:0])
                    | (reg_wdata[ACTGOV_SEL_W-1:0] & byte_mask[ACTGOV_SEL_W-1:0]);
        settle_q <= SETTLE_W'(ACTGOV_LATENCY);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Timing set: shadow written by software, live applied by a commit
  vt_timing_regs_t timing_shadow_q;
  vt_timing_regs_t timing_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_shadow_q <= TIMING_RESET;
      timing_live_q   <= TIMING_RESET;
    end else begin
      for (int unsigned i = 0; i < TIMING_REGS; i++) begin
        if (wr && dec_q.timing && 32'(dec_q.word) == i) begin
          timing_shadow_q[i] <= TIMING_REG_W'(masked_write(
              APB_DATA_W'(timing_shadow_q[i]),
              reg_wdata,
              byte_mask,
              i >= TIMING_CYCLE_FIRST ? 32'h0000_FFFF : 32'h0000_0FFF
          ));
        end
      end
      if (commit_apply) begin
        timing_live_q <= timing_shadow_q;
      end
    end
  end

  // Policy
  vt_policy_regs_t policy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      policy_q <= POLICY_RESET;
    end else begin
      for (int unsigned i = 0; i < POLICY_REGS; i++) begin
        if (wr && dec_q.policy && 32'(dec_q.word) == i) begin
          policy_q[i] <= masked_write(policy_q[i], reg_wdata, byte_mask, POLICY_MASK[i]);
        end
      end
    end
  end

  // Per-port QoS
  vt_qos_regs_t [NUM_PORTS-1:0] qos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qos_q <= {NUM_PORTS{QOS_RESET}};
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned i = 0; i < QOS_RW_REGS; i++) begin
          if (wr && dec_q.qos && 32'(dec_q.port) == p && 32'(dec_q.word[2:0]) == i) begin
            qos_q[p][i] <= masked_write(qos_q[p][i], reg_wdata, byte_mask, QOS_MASK[i]);
          end
        end
      end
    end
  end

  // ACT throttle
  vt_reg_word_t throttle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      throttle_q <= THROTTLE_RESET;
    end else if (wr && dec_q.throttle) begin
      throttle_q <= masked_write(throttle_q, reg_wdata, byte_mask, THROTTLE_MASK);
    end
  end

  // Bank turns
  vt_reg_word_t row_turn_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_turn_q <= ROW_TURN_RESET;
    end else if (wr && dec_q.row_turn) begin
      row_turn_q <= masked_write(row_turn_q, reg_wdata, byte_mask, ROW_TURN_MASK);
    end
  end

  // Init and ZQ tables
  vt_tbl_words_t [INIT_ENTRIES-1:0] init_words_q;
  vt_tbl_words_t [  ZQ_ENTRIES-1:0] zq_words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_words_q <= '0;
      zq_words_q   <= '0;
    end else begin
      for (int unsigned n = 0; n < INIT_ENTRIES; n++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          if (wr && dec_q.init_table && 32'(dec_q.word[5:1]) == n && 32'(dec_q.word[0]) == w) begin
            init_words_q[n][w] <= masked_write(
                init_words_q[n][w],
                reg_wdata,
                byte_mask,
                w == 0 ? TABLE_WORD0_MASK : TABLE_WORD1_MASK
            );
          end
        end
      end
      for (int unsigned n = 0; n < ZQ_ENTRIES; n++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          if (wr && dec_q.zq_table && 32'(dec_q.word[4:1]) == n && 32'(dec_q.word[0]) == w) begin
            zq_words_q[n][w] <= masked_write(zq_words_q[n][w], reg_wdata, byte_mask,
                                             w == 0 ? TABLE_WORD0_MASK : TABLE_WORD1_MASK);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned n = 0; n < INIT_ENTRIES; n++) begin
      init_table[n] = table_entry(init_words_q[n]);
    end
    for (int unsigned n = 0; n < ZQ_ENTRIES; n++) begin
      zq_table[n] = table_entry(zq_words_q[n]);
    end
  end

  // Timing-safe registers and slot table
  logic         safe_hit;
  vt_reg_word_t safe_word;
  vt_safe_cfg_t safe_cfg;

  vt_safe_regs #(
      .NUM_SUBCH(NUM_SUBCH),
      .NUM_RANKS(NUM_RANKS)
  ) u_safe_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .launch   (launch),
      .addr     (reg_addr),
      .write    (wr),
      .wdata    (reg_wdata),
      .byte_mask(byte_mask),
      .status   (safe_status),
      .hit      (safe_hit),
      .rdata    (safe_word),
      .cfg      (safe_cfg),
      .err_clear(safe_err_clear)
  );

  // Read mux
  vt_reg_word_t status_word;
  vt_reg_word_t csr_word;
  vt_reg_word_t block_word;
  logic         hit;

  always_comb begin
    status_word                      = '0;
    status_word[STATUS_INIT_DONE]    = init_done;
    status_word[STATUS_INIT_BUSY]    = init_busy;
    status_word[STATUS_PHY_READY]    = phy_ready;
    status_word[STATUS_DRAM_RESET_N] = dram_reset_n;
    status_word[STATUS_COMMIT_BUSY]  = commit_busy;
    status_word[STATUS_TRAFFIC_ON]   = ctrl_q[CTRL_TRAFFIC_EN];
    for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
      status_word[STATUS_ABO_ACTIVE+k]  = subch_status[k].abo_active;
      status_word[STATUS_ALERT_STUCK+k] = subch_status[k].alert_stuck;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        status_word[STATUS_PD+MAX_RANKS*k+r] = subch_status[k].pd_state[r];
        status_word[STATUS_SR+MAX_RANKS*k+r] = subch_status[k].sr_state[r];
      end
    end
  end

  always_comb begin
    csr_word = '0;
    unique case (csr_index)
      CSR_ID: csr_word = ID_VALUE;
      CSR_BUILD: csr_word = BUILD_VALUE;
      CSR_CTRL: csr_word = ctrl_q;
      CSR_INIT_CTRL: begin
        csr_word[INIT_CTRL_START_BIT] = init_busy;
        csr_word[INIT_CTRL_ZQ_EN_BIT] = zq_en_q;
      end
      CSR_STATUS: csr_word = status_word;
      CSR_INT_STATUS: csr_word[INT_W-1:0] = int_status_q;
      CSR_INT_ENABLE: csr_word[INT_W-1:0] = int_enable_q;
      CSR_CAPACITY: csr_word[CAPACITY_W-1:0] = capacity_q;
      CSR_TIMING_COMMIT: csr_word[COMMIT_BIT] = commit_busy;
      CSR_PHY_CFG: csr_word = phy_cfg_q;
      default: ;
    endcase
  end

  always_comb begin
    block_word = '0;
    hit        = 1'b1;
    if (dec_q.csr) begin
      block_word = csr_word;
    end else if (dec_q.timing) begin
      for (int unsigned i = 0; i < TIMING_REGS; i++) begin
        if (32'(dec_q.word) == i) begin
          block_word = APB_DATA_W'(timing_shadow_q[i]);
        end
      end
    end else if (dec_q.policy) begin
      for (int unsigned i = 0; i < POLICY_REGS; i++) begin
        if (32'(dec_q.word) == i) begin
          block_word = policy_q[i];
        end
      end
    end else if (dec_q.qos) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (32'(dec_q.port) == p) begin
          for (int unsigned i = 0; i < QOS_RW_REGS; i++) begin
            if (32'(dec_q.word[2:0]) == i) begin
              block_word = qos_q[p][i];
            end
          end
          if (dec_q.word[2:0] == QOS_ACT_COUNT) begin
            block_word = qos_act_count[p];
          end
          if (dec_q.word[2:0] == QOS_ABO_COST) begin
            block_word = qos_abo_cost[p];
          end
        end
      end
    end else if (dec_q.ecc) begin
      for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
        if (32'(dec_q.subch) == k) begin
          unique case (vt_ecc_reg_e'(dec_q.word[3:0]))
            ECC_CE_COUNT: block_word = ecc_ce_count[k];
            ECC_UE_COUNT: block_word = ecc_ue_count[k];
            ECC_CE_ADDR: begin
              block_word[LINE_ADDR_W-1:0] = ecc_ce_addr[k];
              block_word[ECC_ADDR_VALID_BIT] = ecc_ce_valid[k];
            end
            ECC_CE_SYND_LO: block_word = ecc_ce_syndrome[k][APB_DATA_W-1:0];
            ECC_CE_SYND_HI: block_word = ecc_ce_syndrome[k][SYNDROME_W-1:APB_DATA_W];
            ECC_UE_ADDR: begin
              block_word[LINE_ADDR_W-1:0] = ecc_ue_addr[k];
              block_word[ECC_ADDR_VALID_BIT] = ecc_ue_valid[k];
            end
            ECC_UE_SYND_LO: block_word = ecc_ue_syndrome[k][APB_DATA_W-1:0];
            ECC_UE_SYND_HI: block_word = ecc_ue_syndrome[k][SYNDROME_W-1:APB_DATA_W];
            default: ;
          endcase
        end
      end
    end else if (dec_q.gov) begin
      unique case (vt_gov_reg_e'(dec_q.word[2:0]))
        GOV_ACTGOV_SEL: block_word[ACTGOV_SEL_W-1:0] = actgov_sel;
        GOV_ACTGOV_COUNT: block_word = actgov_count;
        GOV_ABO_MAX_RANK: begin
          for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
            for (int unsigned r = 0; r < NUM_RANKS; r++) begin
              block_word[(MAX_RANKS*k+r)*ABO_MAX_W+:ABO_MAX_W] = abo_max_rank[k][r];
            end
          end
        end
        GOV_ABO_MAX_BANK: begin
          for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
            for (int unsigned r = 0; r < NUM_RANKS; r++) begin
              block_word[(MAX_RANKS*k+r)*ABO_MAX_W+:ABO_MAX_W] = abo_max_bank[k][r];
            end
          end
        end
        GOV_ABO_COUNT: begin
          for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
            block_word[k*ABO_COUNT_W+:ABO_COUNT_W] = abo_count[k];
          end
        end
        default: ;
      endcase
    end else if (dec_q.init_table) begin
      for (int unsigned n = 0; n < INIT_ENTRIES; n++) begin
        if (32'(dec_q.word[5:1]) == n) begin
          block_word = init_words_q[n][dec_q.word[0]];
        end
      end
    end else if (dec_q.zq_table) begin
      for (int unsigned n = 0; n < ZQ_ENTRIES; n++) begin
        if (32'(dec_q.word[4:1]) == n) begin
          block_word = zq_words_q[n][dec_q.word[0]];
        end
      end
    end else if (dec_q.mrr) begin
      block_word = mrr_data;
    end else if (dec_q.scrub) begin
      for (int unsigned k = 0; k < NUM_SUBCH; k++) begin
        if (32'(dec_q.word) == SCRUB_STATUS_FIRST + k) begin
          block_word = scrub_addr[k];
        end
        if (32'(dec_q.word) == SCRUB_STATUS_FIRST + SCRUB_PASS_OFFSET + k) begin
          block_word = scrub_passes[k];
        end
      end
    end else if (dec_q.throttle) begin
      block_word = throttle_q;
    end else if (dec_q.row_turn) begin
      block_word = row_turn_q;
    end else if (dec_q.throttle_rate) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (32'(dec_q.word[2:0]) == p) block_word = APB_DATA_W'(throttle_rate[p]);
      end
    end else if (safe_hit) begin
      block_word = safe_word;
    end else begin
      hit = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_ack <= 1'b0;
    end else begin
      reg_ack <= dec_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid_q) begin
      reg_rdata <= reg_write ? '0 : block_word;
      reg_err   <= !hit;
    end
  end

  // Shadow set for the commit's settle time
  assign timing_next = timing_cfg(timing_shadow_q);

  // Configuration out
  always_comb begin
    cfg                    = '0;
    cfg.timing             = timing_cfg(timing_live_q);
    cfg.traffic_en         = ctrl_q[CTRL_TRAFFIC_EN];
    cfg.hash_en            = ctrl_q[CTRL_HASH_EN];
    cfg.page_policy        = vt_page_policy_e'(ctrl_q[CTRL_PAGE_POLICY+:2]);
    cfg.refsb_mode         = ctrl_q[CTRL_REFSB_MODE];
    cfg.timing_safe        = ctrl_q[CTRL_TIMING_SAFE];
    cfg.pd_en              = ctrl_q[CTRL_PD_EN];
    cfg.sr_en              = ctrl_q[CTRL_SR_EN];
    cfg.scrub_en           = ctrl_q[CTRL_SCRUB_EN];
    cfg.lat_en             = ctrl_q[CTRL_LAT_EN];
    cfg.lat_port           = ctrl_q[CTRL_LAT_PORT+:PORT_W];
    cfg.rfm_count          = ctrl_q[CTRL_RFM_COUNT+:2];
    cfg.capacity_mb        = capacity_cfg_q;
    cfg.phy_wrlat          = phy_cfg_q[PHY_WRLAT+:4];
    cfg.phy_rdlat          = phy_cfg_q[PHY_RDLAT+:5];
    cfg.alert_lat          = phy_cfg_q[PHY_ALERT_LAT+:4];
    cfg.ref_postpone       = policy_q[POL_REF_CFG][3:0];
    cfg.ref_pullin         = policy_q[POL_REF_CFG][7:4];
    cfg.abo_drain_cyc      = policy_q[POL_ABO_DRAIN][CYC_W-1:0];
    cfg.abo_stuck_cyc      = policy_q[POL_ABO_STUCK][CYC_W-1:0];
    cfg.pd_idle_cyc        = policy_q[POL_PD_IDLE][CYC_W-1:0];
    cfg.sr_idle_cyc        = policy_q[POL_SR_IDLE][CYC_W-1:0];
    cfg.adapt_idle_cyc     = policy_q[POL_ADAPT_IDLE][CYC_W-1:0];
    cfg.age_cap_cyc        = policy_q[POL_AGE_CAP][CYC_W-1:0];
    cfg.wr_age_cap_cyc     = policy_q[POL_WR_AGE_CAP][CYC_W-1:0];
    cfg.wm_high            = policy_q[POL_WATERMARK][5:0];
    cfg.wm_low             = policy_q[POL_WATERMARK][13:8];
    cfg.rank_switch        = policy_q[POL_SCHED_CFG][4:0];
    cfg.lat_reserve        = policy_q[POL_SCHED_CFG][11:8];
    cfg.epoch_cyc          = policy_q[POL_EPOCH][LONG_CYC_W-1:0];
    cfg.zq_interval_cyc    = policy_q[POL_ZQ_INTERVAL][LONG_CYC_W-1:0];
    cfg.scrub_interval_cyc = policy_q[POL_SCRUB_INTERVAL][LONG_CYC_W-1:0];
    cfg.cadence_cyc        = policy_q[POL_CADENCE][CYC_W-1:0];
    cfg.safe_act_cap       = policy_q[POL_SAFE_ACT_CAP][7:0];
    cfg.throttle_floor     = throttle_q[THROTTLE_FLOOR+:16];
    cfg.throttle_step      = throttle_q[THROTTLE_STEP+:4];
    cfg.throttle_en        = throttle_q[THROTTLE_EN];
    cfg.row_turn           = row_turn_q[7:0];
    cfg.safe               = safe_cfg;
    for (int unsigned p = 0; p < MAX_PORTS; p++) begin
      cfg.port[p] = qos_cfg(QOS_RESET);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p] = qos_cfg(qos_q[p]);
    end
  end

  assign zq_en = zq_en_q;

endmodule
