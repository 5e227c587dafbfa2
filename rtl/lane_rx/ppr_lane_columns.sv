// =============================================================================
// ppr_lane_columns.sv : columns of a classified block after the buffer
// =============================================================================
module ppr_lane_columns
  import ppr_pkg::*;
#(
    parameter type ctrl_t,
    parameter type blk_t  = block_t
) (
    input  logic  [BLOCK_BITS-1:0] plain,
    input  ctrl_t                  ctrl,
    output blk_t                   block
);

  localparam col_t COL_T_CHAR = '{kind: COL_T, data: COL_DATA_T};
  localparam col_t COL_P_CHAR = '{kind: COL_P, data: COL_DATA_P};
  localparam col_t COL_E_CHAR = '{kind: COL_E, data: COL_DATA_E};

  function automatic col_t column(col_kind_e kind, logic [31:0] data, logic [23:0] start_bytes);
    case (kind)
      COL_D:   return '{kind: COL_D, data: data};
      COL_S:   return '{kind: COL_S, data: {start_bytes, CHAR_SOP}};
      COL_T:   return COL_T_CHAR;
      COL_P:   return COL_P_CHAR;
      default: return COL_E_CHAR;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Column data
  // ---------------------------------------------------------------------------
  // Column 0 of a data block is bytes 0 to 3, and behind a type byte (a D
  // column followed by a character) bytes 1 to 4.
  logic [BLOCK_BITS-3:0] payload;
  logic [          31:0] first_data;

  assign payload    = plain[BLOCK_BITS-1:2];
  assign first_data = (plain[1:0] == SYNC_DATA) ? payload[31:0] : payload[39:8];

  always_comb begin
    block.link      = ctrl.link;
    block.code_err  = ctrl.code_err;
    block.eb_insert = 1'b0;
    block.eb_delete = 1'b0;
    block.col[0]    = column(ctrl.kind[0], first_data, payload[31:8]);
    block.col[1]    = column(ctrl.kind[1], payload[63:32], payload[63:40]);
  end

endmodule
