// =============================================================================
// ppr_crc32.sv : CRC-32 engine over the columns of one word
// =============================================================================
module ppr_crc32
  import ppr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // Column data, one cycle ahead of its controls
    input logic [WORD_COLS-1:0][COL_BITS-1:0] data,

    // Controls
    input logic                    update,
    input logic                    start,
    input logic [COL_IDX_BITS-1:0] start_col,
    input logic [   WORD_COLS-1:0] mask,
    input logic [COL_IDX_BITS-1:0] check_col,

    // Residue check, the cycle after the controls
    output logic match
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [COL_BITS-1:0] POLY = 32'hEDB8_8320;
  localparam logic [COL_BITS-1:0] INIT = 32'hFFFF_FFFF;
  // Register value left by a message followed by its own CRC, before the final
  // inversion, so the T column can be checked without locating the CRC column.
  localparam logic [COL_BITS-1:0] RESIDUE = 32'hDEBB_20E3;

  // Column b of a matrix is the image of input bit b
  typedef logic [COL_BITS-1:0][COL_BITS-1:0] matrix_t;
  typedef logic [WORD_COLS-1:0][COL_BITS-1:0] col_values_t;

  function automatic logic [COL_BITS-1:0] advance(logic [COL_BITS-1:0] value, int unsigned cols);
    for (int unsigned step = 0; step < cols * COL_BITS; step++) begin
      value = {1'b0, value[COL_BITS-1:1]} ^ (value[0] ? POLY : '0);
    end
    return value;
  endfunction

  function automatic matrix_t advance_matrix(int unsigned cols);
    matrix_t matrix;
    for (int unsigned b = 0; b < COL_BITS; b++) begin
      matrix[b] = advance(COL_BITS'(1) << b, cols);
    end
    return matrix;
  endfunction

  function automatic logic [COL_BITS-1:0] apply(matrix_t matrix, logic [COL_BITS-1:0] value);
    logic [COL_BITS-1:0] result = '0;
    for (int unsigned b = 0; b < COL_BITS; b++) begin
      result ^= matrix[b] & {COL_BITS{value[b]}};
    end
    return result;
  endfunction

  // Constant advanced from column c to the end of the word
  function automatic col_values_t word_table(logic [COL_BITS-1:0] value);
    col_values_t table_values;
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      table_values[c] = advance(value, WORD_COLS - c);
    end
    return table_values;
  endfunction

  localparam matrix_t WORD_MATRIX = advance_matrix(WORD_COLS);
  localparam col_values_t INIT_AT = word_table(INIT);
  localparam col_values_t RESIDUE_AT = word_table(RESIDUE);

  // ---------------------------------------------------------------------------
  // Column products
  // ---------------------------------------------------------------------------
  // Every column is advanced to the end of the word, so a packet that ends
  // early is compared against a residue advanced by the same distance.
  col_values_t product_q;

  for (genvar c = 0; c < WORD_COLS; c++) begin : g_product
    localparam matrix_t COL_MATRIX = advance_matrix(WORD_COLS - c);

    always_ff @(posedge core_clk) begin
      product_q[c] <= apply(COL_MATRIX, data[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Running value
  // ---------------------------------------------------------------------------
  logic [    COL_BITS-1:0] state_q;
  logic [    COL_BITS-1:0] state_d;
  logic [COL_IDX_BITS-1:0] check_col_q;

  always_comb begin
    state_d = start ? INIT_AT[start_col] : apply(WORD_MATRIX, state_q);
    for (int unsigned c = 0; c < WORD_COLS; c++) begin
      state_d ^= product_q[c] & {COL_BITS{mask[c]}};
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q     <= '0;
      check_col_q <= '0;
    end else begin
      if (update) begin
        state_q <= state_d;
      end
      check_col_q <= check_col;
    end
  end

  // ---------------------------------------------------------------------------
  // Residue check
  // ---------------------------------------------------------------------------
  assign match = state_q == RESIDUE_AT[check_col_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_start_updates :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) start |-> update);

  a_mask_from_start :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   start |-> (mask & ((WORD_COLS'(1) << start_col) - 1'b1)) == '0);

  a_mask_with_update :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !update |-> mask == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
