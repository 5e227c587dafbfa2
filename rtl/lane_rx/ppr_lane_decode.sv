// =============================================================================
// ppr_lane_decode.sv : descrambler and 64b/66b block decode
// =============================================================================
module ppr_lane_decode
  import ppr_pkg::*;
#(
    parameter type blk_t = block_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [BLOCK_BITS-1:0] in_block,
    output logic                  out_valid,
    output blk_t                  out_block,
    output logic [BLOCK_BITS-1:0] out_plain
);

  localparam int unsigned PAYLOAD_BITS = BLOCK_BITS - 2;
  localparam int unsigned TAP_DISTANCE = SCRAMBLER_BITS - SCRAMBLER_TAP;

  localparam col_t COL_T_CHAR = '{kind: COL_T, data: COL_DATA_T};
  localparam col_t COL_P_CHAR = '{kind: COL_P, data: COL_DATA_P};
  localparam col_t COL_E_CHAR = '{kind: COL_E, data: COL_DATA_E};

  // ---------------------------------------------------------------------------
  // Descrambler
  // ---------------------------------------------------------------------------
  // The history holds the last received scrambled bits, oldest at bit 0, so
  // received[SCRAMBLER_BITS+i] is payload bit i and the taps sit 39 and 58
  // positions below it.
  logic [             SCRAMBLER_BITS-1:0] history_q;
  logic [SCRAMBLER_BITS+PAYLOAD_BITS-1:0] received;
  logic [               PAYLOAD_BITS-1:0] payload;

  assign received = {in_block[BLOCK_BITS-1:2], history_q};

  for (genvar i = 0; i < PAYLOAD_BITS; i++) begin : g_descramble
    assign payload[i] = received[SCRAMBLER_BITS+i] ^ received[TAP_DISTANCE+i] ^ received[i];
  end

  // ---------------------------------------------------------------------------
  // Block decode
  // ---------------------------------------------------------------------------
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

  logic [7:0] block_type;
  logic [7:0] char_first;
  logic [7:0] char_second;
  blk_t       decoded;

  assign block_type  = payload[7:0];
  assign char_first  = payload[15:8];
  assign char_second = payload[47:40];

  always_comb begin
    decoded.link      = LINK_NONE;
    decoded.code_err  = 1'b0;
    decoded.eb_insert = 1'b0;
    decoded.eb_delete = 1'b0;
    decoded.col[0]    = COL_E_CHAR;
    decoded.col[1]    = COL_E_CHAR;

    if (in_block[1:0] == SYNC_DATA) begin
      decoded.col[0] = '{kind: COL_D, data: payload[31:0]};
      decoded.col[1] = '{kind: COL_D, data: payload[63:32]};
    end else if (in_block[1:0] == SYNC_CTRL) begin
      case (block_type)
        BT_S_D: begin
          decoded.col[0] = '{kind: COL_S, data: {payload[31:8], CHAR_SOP}};
          decoded.col[1] = '{kind: COL_D, data: payload[63:32]};
        end
        BT_C_S: begin
          decoded.col[0]   = char_col(char_first);
          decoded.col[1]   = '{kind: COL_S, data: {payload[63:40], CHAR_SOP}};
          decoded.code_err = char_bad(char_first);
        end
        BT_D_C: begin
          decoded.col[0]   = '{kind: COL_D, data: payload[39:8]};
          decoded.col[1]   = char_col(char_second);
          decoded.code_err = char_bad(char_second);
        end
        BT_C_C: begin
          decoded.col[0]   = char_col(char_first);
          decoded.col[1]   = char_col(char_second);
          decoded.code_err = char_bad(char_first) | char_bad(char_second);
        end

        // Link words fill the block, columns read as fill
        CHAR_IDLE, CHAR_XOFF, CHAR_XON, CHAR_CLEAR: begin
          decoded.col[0] = COL_P_CHAR;
          decoded.col[1] = COL_P_CHAR;
          case (block_type)
            CHAR_IDLE: decoded.link = LINK_IDLE;
            CHAR_XOFF: decoded.link = LINK_XOFF;
            CHAR_XON:  decoded.link = LINK_XON;
            default:   decoded.link = LINK_CLEAR;
          endcase
        end

        default: decoded.code_err = 1'b1;
      endcase
    end else begin
      decoded.code_err = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    history_q <= received[PAYLOAD_BITS+:SCRAMBLER_BITS];
    out_block <= decoded;
    out_plain <= {payload, in_block[1:0]};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_block));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
