// Timing-safe mode registers (0x0240 to 0x0258) and the slot table (0x1400 to 0x15FC)
module vt_safe_regs
  import vt_pkg::*;
  import vt_init_pkg::*;
#(
    parameter int unsigned NUM_SUBCH = 2,
    parameter int unsigned NUM_RANKS = 2
) (
    input logic clk,
    input logic rst_n,

    // Access, decoded in the launch cycle and performed in the next
    input  logic            launch,
    // verilator lint_off UNUSEDSIGNAL
    // Byte lanes are selected by the strobes
    input  vt_reg_addr_t    addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            write,
    input  vt_reg_word_t    wdata,
    input  vt_reg_word_t    byte_mask,
    input  vt_safe_status_t status,
    output logic            hit,
    output vt_reg_word_t    rdata,

    output vt_safe_cfg_t cfg,
    output logic         err_clear
);

  // Decode
  logic reg_sel;
  logic table_sel;
  logic reg_q;
  logic table_q;
  vt_safe_reg_e reg_index_q;
  logic [SAFE_SLOT_W-1:0] slot_index_q;

  assign reg_sel = addr[15:8] == BLOCK_POLICY && addr[7:5] == SAFE_WORD_BASE[7:5] && addr[4:2] <= 3'(SAFE_CLEAR);
  assign table_sel = addr[15:8] == BLOCK_SAFE_TABLE_LO || addr[15:8] == BLOCK_SAFE_TABLE_HI;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_q   <= 1'b0;
      table_q <= 1'b0;
    end else if (launch) begin
      reg_q   <= reg_sel;
      table_q <= table_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      reg_index_q  <= vt_safe_reg_e'(addr[4:2]);
      slot_index_q <= {addr[8], addr[7:2]};
    end
  end

  assign hit = reg_q || table_q;

  // Registers and table
  vt_safe_rw_t rw_q;
  vt_reg_word_t [SAFE_SLOTS-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rw_q <= SAFE_RW_RESET;
      slot_q <= '0;
      err_clear <= 1'b0;
    end else begin
      err_clear <= write && reg_q && reg_index_q == SAFE_CLEAR && byte_mask[0] && wdata[0];
      for (int unsigned i = 0; i < SAFE_RW_REGS; i++) begin
        if (write && reg_q && 32'(reg_index_q) == i) begin
          rw_q[i] <= (rw_q[i] & ~(byte_mask & SAFE_RW_MASK[i])) | (wdata & byte_mask & SAFE_RW_MASK[i]);
        end
      end
      for (int unsigned s = 0; s < SAFE_SLOTS; s++) begin
        if (write && table_q && 32'(slot_index_q) == s) begin
          slot_q[s] <= (slot_q[s] & ~(byte_mask & SAFE_SLOT_MASK)) | (wdata & byte_mask & SAFE_SLOT_MASK);
        end
      end
    end
  end

  // Read data
  always_comb begin
    rdata = '0;
    if (table_q) begin
      rdata = slot_q[slot_index_q];
    end else begin
      unique case (reg_index_q)
        SAFE_FRAME, SAFE_LEAD, SAFE_REF_WIN, SAFE_RFM_WIN: rdata = rw_q[reg_index_q[1:0]];
        SAFE_STATUS: begin
          rdata[1:0] = status.state;
          rdata[SAFE_STATUS_ERR+:NUM_SUBCH] = status.config_err[NUM_SUBCH-1:0];
        end
        SAFE_ENTRY: rdata[LONG_CYC_W-1:0] = status.entry_cyc;
        default: ;
      endcase
    end
  end

  // Configuration. A slot naming rank 1 in a one-rank build is idle.
  always_comb begin
    cfg.slot_len    = rw_q[SAFE_FRAME][7:0];
    cfg.frame_slots = rw_q[SAFE_FRAME][23:16];
    cfg.lead        = rw_q[SAFE_LEAD][7:0];
    cfg.ref_offset  = rw_q[SAFE_REF_WIN][15:0];
    cfg.ref_len     = rw_q[SAFE_REF_WIN][31:16];
    cfg.rfm_offset  = rw_q[SAFE_RFM_WIN][15:0];
    cfg.rfm_len     = rw_q[SAFE_RFM_WIN][31:16];
    for (int unsigned s = 0; s < SAFE_SLOTS; s++) begin
      cfg.slot[s].owner = slot_q[s][2:0];
      cfg.slot[s].dir   = vt_slot_dir_e'(slot_q[s][5:4]);
      cfg.slot[s].bg    = slot_q[s][10:8];
      cfg.slot[s].rank  = slot_q[s][12];
      if (NUM_RANKS < 2 && slot_q[s][SAFE_SLOT_RANK_BIT]) cfg.slot[s].dir = SLOT_IDLE;
    end
  end

endmodule
