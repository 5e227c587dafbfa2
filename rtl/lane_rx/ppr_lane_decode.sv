// =============================================================================
// ppr_lane_decode.sv : descrambler and 64b/66b block classification
// =============================================================================
module ppr_lane_decode
  import ppr_pkg::*;
#(
    parameter type ctrl_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic  [BLOCK_BITS-1:0] in_block,
    output logic                   out_valid,
    output logic  [BLOCK_BITS-1:0] out_plain,
    output ctrl_t                  out_ctrl
);

  localparam int unsigned PAYLOAD_BITS = BLOCK_BITS - 2;
  localparam int unsigned TAP_DISTANCE = SCRAMBLER_BITS - SCRAMBLER_TAP;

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
  // Block table
  // ---------------------------------------------------------------------------
  // Only the column kinds, the link word and the code error are found here.
  // The core side takes the column data from the descrambled block.
  function automatic col_kind_e char_kind(logic [7:0] char);
    case (char)
      CHAR_EOP:  return COL_T;
      CHAR_IDLE: return COL_P;
      default:   return COL_E;
    endcase
  endfunction

  function automatic logic char_bad(logic [7:0] char);
    return !(char inside {CHAR_EOP, CHAR_IDLE, CHAR_ERROR});
  endfunction

  logic  [7:0] block_type;
  logic  [7:0] char_first;
  logic  [7:0] char_second;
  ctrl_t       ctrl;

  assign block_type  = payload[7:0];
  assign char_first  = payload[15:8];
  assign char_second = payload[47:40];

  always_comb begin
    ctrl.link     = LINK_NONE;
    ctrl.code_err = 1'b0;
    ctrl.kind[0]  = COL_E;
    ctrl.kind[1]  = COL_E;

    if (in_block[1:0] == SYNC_DATA) begin
      ctrl.kind[0] = COL_D;
      ctrl.kind[1] = COL_D;
    end else if (in_block[1:0] == SYNC_CTRL) begin
      case (block_type)
        BT_S_D: begin
          ctrl.kind[0] = COL_S;
          ctrl.kind[1] = COL_D;
        end
        BT_C_S: begin
          ctrl.kind[0]  = char_kind(char_first);
          ctrl.kind[1]  = COL_S;
          ctrl.code_err = char_bad(char_first);
        end
        BT_D_C: begin
          ctrl.kind[0]  = COL_D;
          ctrl.kind[1]  = char_kind(char_second);
          ctrl.code_err = char_bad(char_second);
        end
        BT_C_C: begin
          ctrl.kind[0]  = char_kind(char_first);
          ctrl.kind[1]  = char_kind(char_second);
          ctrl.code_err = char_bad(char_first) | char_bad(char_second);
        end

        // Link words fill the block, columns read as fill
        CHAR_IDLE, CHAR_XOFF, CHAR_XON, CHAR_CLEAR: begin
          ctrl.kind[0] = COL_P;
          ctrl.kind[1] = COL_P;
          case (block_type)
            CHAR_IDLE: ctrl.link = LINK_IDLE;
            CHAR_XOFF: ctrl.link = LINK_XOFF;
            CHAR_XON:  ctrl.link = LINK_XON;
            default:   ctrl.link = LINK_CLEAR;
          endcase
        end

        default: ctrl.code_err = 1'b1;
      endcase
    end else begin
      ctrl.code_err = 1'b1;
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
    out_plain <= {payload, in_block[1:0]};
    out_ctrl  <= ctrl;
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
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_plain, out_ctrl}
  ));

  a_link_fills_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && out_ctrl.link != LINK_NONE |-> out_ctrl.kind == {COL_P, COL_P});
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
