// Write data buffer: one line per WQ entry in a 1R1W RAM with byte enables.
// Admission and read-modify-write merges share the write port and merges win,
// so an admitted line that loses the port waits in a two-line staging buffer.
// The line for a WR issued in cycle c is read in c + WRLAT - 2 and leaves here
// in c + WRLAT - 1, one encoder register ahead of the PHY.
module vt_txq_wdb
  import vt_pkg::*;
#(
    parameter  int unsigned WQ_DEPTH = 32,
    localparam int unsigned WQ_W     = $clog2(WQ_DEPTH),
    localparam int unsigned WRLAT_W  = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [WRLAT_W-1:0] wrlat,

    // admission
    input  logic                  adm_valid,
    input  logic [      WQ_W-1:0] adm_idx,
    input  logic [    LINE_W-1:0] adm_data,
    input  logic [LINE_BYTES-1:0] adm_strb,
    output logic                  adm_staged,
    output logic                  stage_write,
    output logic [      WQ_W-1:0] stage_idx,
    output logic                  stage_busy_next,

    // merge
    input logic                  mrg_valid,
    input logic [      WQ_W-1:0] mrg_idx,
    input logic [    LINE_W-1:0] mrg_data,
    input logic [LINE_BYTES-1:0] mrg_be,

    // read-out
    input  logic              wr_issue,
    input  logic [  WQ_W-1:0] wr_idx,
    output logic              ro_valid,
    output logic [  WQ_W-1:0] ro_idx,
    output logic              wdb_valid,
    output logic [LINE_W-1:0] wdb_data
);

  localparam int unsigned STAGES = 2;
  localparam int unsigned MIN_WRLAT = 3;
  localparam int unsigned MAX_WRLAT = 15;
  localparam int unsigned DELAYS = MAX_WRLAT - MIN_WRLAT + 1;
  localparam int unsigned TAP_W = $clog2(DELAYS);

  // Staging buffer, slot 0 is the head
  logic [STAGES-1:0]                 stage_valid_q;
  logic [STAGES-1:0][      WQ_W-1:0] stage_idx_q;
  logic [STAGES-1:0][    LINE_W-1:0] stage_data_q;
  logic [STAGES-1:0][LINE_BYTES-1:0] stage_strb_q;

  logic [STAGES-1:0]                 stage_valid_d;
  logic [STAGES-1:0][      WQ_W-1:0] stage_idx_d;
  logic [STAGES-1:0][    LINE_W-1:0] stage_data_d;
  logic [STAGES-1:0][LINE_BYTES-1:0] stage_strb_d;

  logic                              port_free;
  logic                              adm_direct;
  logic                              stage_pop;

  assign port_free   = !mrg_valid;
  assign stage_pop   = port_free && stage_valid_q[0];
  assign adm_direct  = adm_valid && port_free && !stage_valid_q[0];
  assign adm_staged  = adm_valid && !adm_direct;
  assign stage_write = stage_pop;
  assign stage_idx   = stage_idx_q[0];

  always_comb begin
    stage_valid_d = stage_valid_q;
    stage_idx_d   = stage_idx_q;
    stage_data_d  = stage_data_q;
    stage_strb_d  = stage_strb_q;

    // pop the head
    if (stage_pop) begin
      for (int unsigned s = 0; s + 1 < STAGES; s++) begin
        stage_valid_d[s] = stage_valid_q[s+1];
        stage_idx_d[s]   = stage_idx_q[s+1];
        stage_data_d[s]  = stage_data_q[s+1];
        stage_strb_d[s]  = stage_strb_q[s+1];
      end
      stage_valid_d[STAGES-1] = 1'b0;
    end

    // push behind the last waiting line
    if (adm_staged) begin
      for (int unsigned s = STAGES; s > 0; s--) begin
        if (!stage_valid_d[s-1] && (s == 1 || stage_valid_d[s-2])) begin
          stage_valid_d[s-1] = 1'b1;
          stage_idx_d[s-1]   = adm_idx;
          stage_data_d[s-1]  = adm_data;
          stage_strb_d[s-1]  = adm_strb;
        end
      end
    end
  end

  assign stage_busy_next = |stage_valid_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    stage_idx_q  <= stage_idx_d;
    stage_data_q <= stage_data_d;
    stage_strb_q <= stage_strb_d;
  end

  // Write port: merge, then staging head, then a direct admission
  logic                  ram_we;
  logic [      WQ_W-1:0] ram_waddr;
  logic [    LINE_W-1:0] ram_wdata;
  logic [LINE_BYTES-1:0] ram_wbe;

  always_comb begin
    ram_we    = mrg_valid || stage_pop || adm_direct;
    ram_waddr = adm_idx;
    ram_wdata = adm_data;
    ram_wbe   = adm_strb;
    if (mrg_valid) begin
      ram_waddr = mrg_idx;
      ram_wdata = mrg_data;
      ram_wbe   = mrg_be;
    end else if (stage_pop) begin
      ram_waddr = stage_idx_q[0];
      ram_wdata = stage_data_q[0];
      ram_wbe   = stage_strb_q[0];
    end
  end

  // WR delay line, entry s holds the WR issued s + 1 cycles ago
  logic [DELAYS-1:0]           delay_valid_q;
  logic [DELAYS-1:0][WQ_W-1:0] delay_idx_q;
  logic [ TAP_W-1:0]           tap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DELAYS-2:0], wr_issue};
    end
  end

  always_ff @(posedge clk) begin
    delay_idx_q <= {delay_idx_q[DELAYS-2:0], wr_idx};
  end

  assign tap = wrlat < WRLAT_W'(MIN_WRLAT) ? '0 : TAP_W'(wrlat - WRLAT_W'(MIN_WRLAT));
  assign ro_valid = delay_valid_q[tap];
  assign ro_idx = delay_idx_q[tap];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdb_valid <= 1'b0;
    end else begin
      wdb_valid <= ro_valid;
    end
  end

  vt_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(WQ_DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wbe  (ram_wbe),
      .re   (ro_valid),
      .raddr(ro_idx),
      .rdata(wdb_data)
  );

endmodule
