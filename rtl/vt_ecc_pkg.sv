// Hsiao (72,64) code tables shared by the ECC encoder and decoder
package vt_ecc_pkg;
  import vt_pkg::*;

  localparam int unsigned COLUMN_VALUES = 1 << CODEWORD_CHECK_W;
  localparam int unsigned LOW_WEIGHT = 3;
  localparam int unsigned HIGH_WEIGHT = 5;
  localparam int unsigned LOW_WEIGHT_COLUMNS = 56;

  typedef logic [CODEWORD_DATA_W-1:0][CODEWORD_CHECK_W-1:0] vt_ecc_columns_t;
  typedef logic [CODEWORD_CHECK_W-1:0][CODEWORD_DATA_W-1:0] vt_ecc_masks_t;

  // Data columns: every weight-3 value in increasing order, then the lowest
  // weight-5 values, until all data bits have one
  function automatic vt_ecc_columns_t hsiao_columns();
    vt_ecc_columns_t columns;
    int unsigned     next;
    columns = '0;
    next = 0;
    for (int unsigned value = 0; value < COLUMN_VALUES; value++) begin
      if ($countones(value) == LOW_WEIGHT && next < LOW_WEIGHT_COLUMNS) begin
        columns[next] = CODEWORD_CHECK_W'(value);
        next++;
      end
    end
    for (int unsigned value = 0; value < COLUMN_VALUES; value++) begin
      if ($countones(value) == HIGH_WEIGHT && next < CODEWORD_DATA_W) begin
        columns[next] = CODEWORD_CHECK_W'(value);
        next++;
      end
    end
    return columns;
  endfunction

  // Data bits feeding each check bit
  function automatic vt_ecc_masks_t hsiao_masks();
    vt_ecc_columns_t columns;
    vt_ecc_masks_t   masks;
    columns = hsiao_columns();
    masks   = '0;
    for (int unsigned check = 0; check < CODEWORD_CHECK_W; check++) begin
      for (int unsigned data = 0; data < CODEWORD_DATA_W; data++) begin
        masks[check][data] = columns[data][check];
      end
    end
    return masks;
  endfunction

  localparam vt_ecc_columns_t HSIAO_COLUMNS = hsiao_columns();
  localparam vt_ecc_masks_t HSIAO_MASKS = hsiao_masks();

  // Check bits of one codeword
  function automatic logic [CODEWORD_CHECK_W-1:0] hsiao_check(
      input logic [CODEWORD_DATA_W-1:0] data);
    logic [CODEWORD_CHECK_W-1:0] check;
    for (int unsigned bit_index = 0; bit_index < CODEWORD_CHECK_W; bit_index++) begin
      check[bit_index] = ^(data & HSIAO_MASKS[bit_index]);
    end
    return check;
  endfunction

  // Check byte of codeword k sits in the ECC byte of beat 2k
  localparam int unsigned BEATS_PER_CODEWORD = 2;
  localparam int unsigned ECC_LANE_BYTE_W = ECC_LANE_W / (CODEWORDS * BEATS_PER_CODEWORD);
  localparam int unsigned CODEWORD_LANE_W = BEATS_PER_CODEWORD * ECC_LANE_BYTE_W;

  // Log counters
  localparam int unsigned ECC_COUNT_W = 32;

endpackage
