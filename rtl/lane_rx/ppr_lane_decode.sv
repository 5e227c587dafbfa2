// =============================================================================
// ppr_lane_decode.sv : 64b/66b block decode of a descrambled block
// =============================================================================
module ppr_lane_decode
  import ppr_pkg::*;
#(
    parameter type blk_t = block_t
) (
    input  logic [BLOCK_BITS-1:0] plain,
    output blk_t                  block
);

  localparam int unsigned PAYLOAD_BITS = BLOCK_BITS - 2;

  localparam col_t COL_T_CHAR = '{kind: COL_T, data: COL_DATA_T};
  localparam col_t COL_P_CHAR = '{kind: COL_P, data: COL_DATA_P};
  localparam col_t COL_E_CHAR = '{kind: COL_E, data: COL_DATA_E};

  function automatic col_t char_col(logic [7:0] char);
    case (char)
      CHAR_EOP:  return COL_T_CHAR;
      CHAR_IDLE: return COL_P_CHAR;
      default:   return COL_E_CHAR;
    endcase
  endfunction

  function automatic logic char_bad(logic [7:0] char);
    return !(char inside {CHAR_EOP, CHAR_IDLE, CHAR_ERROR});
  endfunction

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  logic [             1:0] sync;
  logic [PAYLOAD_BITS-1:0] payload;
  logic [             7:0] block_type;
  logic [             7:0] char_first;
  logic [             7:0] char_second;

  assign sync        = plain[1:0];
  assign payload     = plain[BLOCK_BITS-1:2];
  assign block_type  = payload[7:0];
  assign char_first  = payload[15:8];
  assign char_second = payload[47:40];

  // ---------------------------------------------------------------------------
  // Block table
  // ---------------------------------------------------------------------------
  always_comb begin
    block.link      = LINK_NONE;
    block.code_err  = 1'b0;
    block.eb_insert = 1'b0;
    block.eb_delete = 1'b0;
    block.col[0]    = COL_E_CHAR;
    block.col[1]    = COL_E_CHAR;

    if (sync == SYNC_DATA) begin
      block.col[0] = '{kind: COL_D, data: payload[31:0]};
      block.col[1] = '{kind: COL_D, data: payload[63:32]};
    end else if (sync == SYNC_CTRL) begin
      case (block_type)
        BT_S_D: begin
          block.col[0] = '{kind: COL_S, data: {payload[31:8], CHAR_SOP}};
          block.col[1] = '{kind: COL_D, data: payload[63:32]};
        end
        BT_C_S: begin
          block.col[0]   = char_col(char_first);
          block.col[1]   = '{kind: COL_S, data: {payload[63:40], CHAR_SOP}};
          block.code_err = char_bad(char_first);
        end
        BT_D_C: begin
          block.col[0]   = '{kind: COL_D, data: payload[39:8]};
          block.col[1]   = char_col(char_second);
          block.code_err = char_bad(char_second);
        end
        BT_C_C: begin
          block.col[0]   = char_col(char_first);
          block.col[1]   = char_col(char_second);
          block.code_err = char_bad(char_first) | char_bad(char_second);
        end

        // Link words fill the block, columns read as fill
        CHAR_IDLE, CHAR_XOFF, CHAR_XON, CHAR_CLEAR: begin
          block.col[0] = COL_P_CHAR;
          block.col[1] = COL_P_CHAR;
          case (block_type)
            CHAR_IDLE: block.link = LINK_IDLE;
            CHAR_XOFF: block.link = LINK_XOFF;
            CHAR_XON:  block.link = LINK_XON;
            default:   block.link = LINK_CLEAR;
          endcase
        end

        default: block.code_err = 1'b1;
      endcase
    end else begin
      block.code_err = 1'b1;
    end
  end

endmodule
