// Scheduler stage 3: full commands, final timing check and the slot registers.
// The stage 2 winners are checked against vt_tcheck for this cycle, which has
// seen every earlier command, and get their earliest phases. When the row and
// column commands would overlap on the CA bus we try the column first, then the
// row first, and otherwise drop one of them (the queue's, before maintenance).
module vt_sched_issue
  import vt_pkg::*;
  import vt_tcheck_pkg::*;
  import vt_sched_pkg::*;
#(
    parameter int unsigned NUM_RANKS = 2,
    parameter int unsigned RQ_DEPTH  = 64,
    parameter int unsigned WQ_DEPTH  = 32
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  vt_row_pick_t                                  row_pick,
    input  vt_col_pick_t                                  col_pick,
    input  logic              [NUM_RANKS-1:0]             block_act,
    input  logic              [ RQ_DEPTH-1:0]             rq_valid,
    input  vt_line_addr_t     [ RQ_DEPTH-1:0]             rq_addr,
    input  logic              [ RQ_DEPTH-1:0][PORT_W-1:0] rq_port,
    input  logic              [ RQ_DEPTH-1:0][ TAG_W-1:0] rq_tag,
    input  logic              [ WQ_DEPTH-1:0]             wq_valid,
    input  vt_line_addr_t     [ WQ_DEPTH-1:0]             wq_addr,
    input  logic              [ WQ_DEPTH-1:0][PORT_W-1:0] wq_port,
    input  logic              [ WQ_DEPTH-1:0]             wq_scrub,
    input  logic              [ WQ_DEPTH-1:0]             wq_promote,
    input  logic              [ WQ_DEPTH-1:0][PORT_W-1:0] wq_promote_port,
           vt_tcheck_if.sched                             tc,
    output logic                                          credit_cancel,
    output vt_row_pick_t                                  slot_row,
    output vt_col_pick_t                                  slot_col,
    output vt_row_slot_t                                  row_cmd,
    output vt_col_slot_t                                  col_cmd,
    output vt_rdtag_t                                     col_tag,
    output logic                                          col_push,
    output logic                                          act_valid,
    output logic              [   PORT_W-1:0]             act_port,
    output logic              [   RANK_W-1:0]             act_rank,
    output logic              [     BG_W-1:0]             act_bg,
    output logic              [     BA_W-1:0]             act_bank
);

  localparam int unsigned BI_W = $clog2(NUM_RANKS * BANKS_PER_RANK);
  localparam int unsigned RQ_W = $clog2(RQ_DEPTH);
  localparam int unsigned WQ_W = $clog2(WQ_DEPTH);
  localparam logic [PHASE_W:0] LAST_PHASE = (PHASE_W + 1)'(PHASES - 1);

  // Entry fields of the winners; only the row of row_addr is used
  // verilator lint_off UNUSEDSIGNAL
  vt_line_addr_t row_addr;
  // verilator lint_on UNUSEDSIGNAL
  vt_line_addr_t col_addr;
  logic row_entry_live;
  logic col_entry_live;
  logic [PORT_W-1:0] row_port;
  logic [PORT_W-1:0] col_port;
  logic [BI_W-1:0] row_bank;
  logic [BI_W-1:0] col_bank;

  always_comb begin
    if (row_pick.from_wq) begin
      row_addr = wq_addr[WQ_W'(row_pick.idx)];
      row_entry_live = wq_valid[WQ_W'(row_pick.idx)];
      row_port = wq_promote[WQ_W'(row_pick.idx)] ? wq_promote_port[WQ_W'(row_pick.idx)]
          : wq_port[WQ_W'(row_pick.idx)];
    end else begin
      row_addr = rq_addr[RQ_W'(row_pick.idx)];
      row_entry_live = rq_valid[RQ_W'(row_pick.idx)];
      row_port = rq_port[RQ_W'(row_pick.idx)];
    end
    if (col_pick.from_wq) begin
      col_addr = wq_addr[WQ_W'(col_pick.idx)];
      col_entry_live = wq_valid[WQ_W'(col_pick.idx)];
      col_port = wq_port[WQ_W'(col_pick.idx)];
    end else begin
      col_addr = rq_addr[RQ_W'(col_pick.idx)];
      col_entry_live = rq_valid[RQ_W'(col_pick.idx)];
      col_port = rq_port[RQ_W'(col_pick.idx)];
    end
    if (row_pick.src != SRC_QUEUE) row_entry_live = 1'b1;
    if (col_pick.src != SRC_QUEUE) col_entry_live = 1'b1;
    row_bank = BI_W'({row_pick.rank, row_pick.bg, row_pick.bank});
    col_bank = BI_W'({col_pick.rank, col_pick.bg, col_pick.bank});
  end

  // Readiness this cycle
  logic row_ok;
  logic col_ok;
  logic [PHASE_W-1:0] row_phase;
  logic [PHASE_W-1:0] col_phase;

  always_comb begin
    case (row_pick.cmd)
      ROW_ACT: begin
        row_ok = tc.act_ok[row_bank] && !block_act[row_pick.rank];
        row_phase = tc.act_phase[row_bank];
      end
      ROW_PRE: begin
        row_ok = tc.pre_ok[row_bank];
        row_phase = tc.pre_phase[row_bank];
      end
      default: begin
        row_ok = tc.rank_ok[row_pick.rank][rank_cmd_of_row(row_pick.cmd, row_pick.bank)];
        row_phase = tc.rank_phase[row_pick.rank][rank_cmd_of_row(row_pick.cmd, row_pick.bank)];
      end
    endcase
    case (col_pick.cmd)
      COL_RD: begin
        col_ok = tc.rd_ok[col_bank];
        col_phase = tc.rd_phase[col_bank];
      end
      COL_WR: begin
        col_ok = tc.wr_ok[col_bank];
        col_phase = tc.wr_phase[col_bank];
      end
      default: begin
        col_ok = tc.rank_ok[col_pick.rank][RK_MRR];
        col_phase = tc.rank_phase[col_pick.rank][RK_MRR];
      end
    endcase
  end

  // Commands and phases
  vt_row_slot_t row_d;
  vt_col_slot_t col_d;
  logic row_go;
  logic col_go;

  always_comb begin
    automatic logic [PHASE_W:0] row_start = {1'b0, row_phase};
    automatic logic [PHASE_W:0] col_start = {1'b0, col_phase};
    automatic
    logic [PHASE_W:0]
    row_after = (row_start > col_start + COL_LEN) ? row_start : col_start + COL_LEN;
    automatic
    logic [PHASE_W:0]
    col_after = (col_start > row_start + row_len(
        row_pick.cmd
    )) ? col_start : row_start + row_len(
        row_pick.cmd
    );
    automatic logic row_first = row_pick.src != SRC_QUEUE && row_pick.src != SRC_IDLE;

    row_go = row_pick.valid && row_entry_live && row_ok;
    col_go = col_pick.valid && col_entry_live && col_ok;

    row_d = '{
        valid: row_go,
        cmd: row_pick.cmd,
        rank: row_pick.rank,
        bg: row_pick.bg,
        bank: row_pick.bank,
        addr:
        (
        row_pick.cmd == ROW_ACT && row_pick.src == SRC_QUEUE
        ) ?
        row_addr.row
        :
        row_pick.addr,
        phase: row_phase
    };
    col_d = '{
        valid: col_go,
        cmd: col_pick.cmd,
        rank: col_pick.rank,
        bg: col_pick.bg,
        bank: col_pick.bank,
        addr: (col_pick.src == SRC_QUEUE) ? COL_ADDR_W'(col_addr.col) : col_pick.addr,
        phase: col_phase
    };

    if (row_go && col_go && !pair_legal(row_d, col_d)) begin
      if (row_after <= LAST_PHASE && pair_legal(
              '{
                  valid: 1'b1,
                  cmd: row_d.cmd,
                  rank: row_d.rank,
                  bg: row_d.bg,
                  bank: row_d.bank,
                  addr: row_d.addr,
                  phase: row_after[PHASE_W-1:0]
              },
              col_d
          )) begin
        row_d.phase = row_after[PHASE_W-1:0];
      end else if (col_after <= LAST_PHASE && pair_legal(
              row_d,
              '{
                  valid: 1'b1,
                  cmd: col_d.cmd,
                  rank: col_d.rank,
                  bg: col_d.bg,
                  bank: col_d.bank,
                  addr: col_d.addr,
                  phase: col_after[PHASE_W-1:0]
              }
          )) begin
        col_d.phase = col_after[PHASE_W-1:0];
      end else if (row_first) begin
        col_d.valid = 1'b0;
      end else begin
        row_d.valid = 1'b0;
      end
    end
  end

  assign tc.row = row_d;
  assign tc.col = col_d;
  assign credit_cancel = col_pick.valid && col_pick.cmd != COL_WR && !col_d.valid;

  // Slot registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_cmd <= '0;
      col_cmd <= '0;
      slot_row <= '0;
      slot_col <= '0;
      col_push <= 1'b0;
      col_tag <= '0;
      act_valid <= 1'b0;
      act_port <= '0;
      act_rank <= '0;
      act_bg <= '0;
      act_bank <= '0;
    end else begin
      row_cmd <= row_d;
      col_cmd <= col_d;
      slot_row <= row_pick;
      slot_row.valid <= row_d.valid;
      slot_col <= col_pick;
      slot_col.valid <= col_d.valid;
      col_push <= col_d.valid && col_d.cmd != COL_WR;
      col_tag.kind <= (col_pick.src != SRC_QUEUE) ? RDTAG_MRR
          : !col_pick.from_wq ? RDTAG_PORT : wq_scrub[WQ_W'(col_pick.idx)] ? RDTAG_SCRUB : RDTAG_RMW;
      col_tag.port <= (col_pick.src == SRC_QUEUE) ? col_port : '0;
      // Port reads carry their reorder slot, read-modify-write reads their WQ index
      col_tag.tag <= (col_pick.src != SRC_QUEUE) ? '0
          : col_pick.from_wq ? TAG_W'(col_pick.idx) : rq_tag[RQ_W'(col_pick.idx)];
      col_tag.addr <= (col_pick.src == SRC_QUEUE) ? col_addr : '0;
      act_valid <= row_d.valid && row_d.cmd == ROW_ACT && row_pick.src == SRC_QUEUE;
      act_port <= row_port;
      act_rank <= row_pick.rank;
      act_bg <= row_pick.bg;
      act_bank <= row_pick.bank;
    end
  end

endmodule
