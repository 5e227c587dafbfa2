// =============================================================================
// ppr_tx_encode.sv : lane striping, block encode and scrambler
// =============================================================================
module ppr_tx_encode
  import ppr_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    // Slot
    input word_t        slot_word,
    input link_e        slot_link,
    input logic   [1:0] slot_blk,
    input lanes_e       slot_lanes,

    // Lane plan of the slot, one-hot per lane
    input logic [NUM_LANES-1:0][WORD_COLS/2-1:0] slot_pick,
    input logic [NUM_LANES-1:0]                  slot_char,
    input logic [NUM_LANES-1:0]                  slot_bond_head,
    input logic [NUM_LANES-1:0]                  slot_bond_tail,
    input logic [NUM_LANES-1:0]                  slot_quiet,

    // RAW loop
    input logic                                 loop_active,
    input logic [NUM_LANES-1:0]                 loop_send,
    input logic [NUM_LANES-1:0][BLOCK_BITS-1:0] loop_plain,

    // Lanes
    output logic [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_data
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned PAYLOAD_BITS = BLOCK_BITS - 2;
  localparam int unsigned TAP_DISTANCE = SCRAMBLER_BITS - SCRAMBLER_TAP;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  typedef struct packed {
    logic                    ctrl;
    logic [PAYLOAD_BITS-1:0] payload;
  } plain_t;

  // ---------------------------------------------------------------------------
  // BOND packets
  // ---------------------------------------------------------------------------
  // Each lane sends FB 07 00 LANE with its CRC, then a T and P block.
  function automatic logic [31:0] bond_crc(logic [7:0] lane);
    logic [31:0] c;
    logic [31:0] bytes;
    c     = 32'hFFFF_FFFF;
    bytes = {lane, 8'h00, CMD_BOND, CHAR_SOP};
    for (int unsigned i = 0; i < 32; i++) begin
      c = (c >> 1) ^ ((c[0] ^ bytes[i]) ? CRC_POLY : 32'h0);
    end
    return ~c;
  endfunction

  function automatic logic [NUM_LANES-1:0][31:0] bond_table();
    logic [NUM_LANES-1:0][31:0] t;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) t[lane] = bond_crc(8'(lane));
    return t;
  endfunction

  localparam logic [NUM_LANES-1:0][31:0] BOND_CRC = bond_table();

  // ---------------------------------------------------------------------------
  // Block encode
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] col_char(col_kind_e kind);
    unique case (kind)
      COL_T:   return CHAR_EOP;
      COL_P:   return CHAR_IDLE;
      default: return CHAR_ERROR;
    endcase
  endfunction

  function automatic logic is_char(col_kind_e kind);
    return kind inside {COL_T, COL_P, COL_E};
  endfunction

  // Unused bytes of a column repeat its character. A pair the table cannot
  // carry only arises from a broken forwarded packet and goes out as E E.
  function automatic plain_t encode_pair(col_t first, col_t second);
    plain_t b;
    logic [7:0] c0;
    logic [7:0] c1;
    c0 = col_char(first.kind);
    c1 = col_char(second.kind);
    b.ctrl = 1'b1;
    if (first.kind == COL_D && second.kind == COL_D) begin
      b.ctrl    = 1'b0;
      b.payload = {second.data, first.data};
    end else if (first.kind == COL_S && second.kind == COL_D) begin
      b.payload = {second.data, first.data[31:8], BT_S_D};
    end else if (is_char(first.kind) && second.kind == COL_S) begin
      b.payload = {second.data[31:8], CHAR_SOP, c0, c0, c0, BT_C_S};
    end else if (first.kind == COL_D && is_char(second.kind)) begin
      b.payload = {c1, c1, c1, first.data, BT_D_C};
    end else if (is_char(first.kind) && is_char(second.kind)) begin
      b.payload = {c1, c1, c1, c1, c0, c0, c0, BT_C_C};
    end else begin
      b.payload = {{4{CHAR_ERROR}}, {3{CHAR_ERROR}}, BT_C_C};
    end
    return b;
  endfunction

  function automatic plain_t link_block(logic [7:0] char);
    plain_t b;
    b.ctrl    = 1'b1;
    b.payload = {8{char}};
    return b;
  endfunction

  function automatic logic [7:0] link_char(link_e link);
    unique case (link)
      LINK_XOFF:  return CHAR_XOFF;
      LINK_XON:   return CHAR_XON;
      LINK_CLEAR: return CHAR_CLEAR;
      default:    return CHAR_IDLE;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Striping
  // ---------------------------------------------------------------------------
  // The four blocks of the word are encoded ahead of the lane select, and the
  // select is an AND-OR of the plan that the arbiter registers with the slot,
  // so the lane mode and block index stay off this path.
  function automatic plain_t bond_head(int unsigned lane);
    plain_t b;
    b.ctrl    = 1'b1;
    b.payload = {BOND_CRC[lane], 8'(lane), 8'h00, CMD_BOND, BT_S_D};
    return b;
  endfunction

  localparam plain_t BOND_TAIL = '{ctrl: 1'b1, payload: {{4{CHAR_IDLE}}, {3{CHAR_EOP}}, BT_C_C}};
  localparam plain_t IDLE_BLOCK = '{ctrl: 1'b1, payload: {8{CHAR_IDLE}}};

  plain_t [WORD_COLS/2-1:0] word_block;
  plain_t                   link_line;
  plain_t [  NUM_LANES-1:0] plain;

  always_comb begin
    for (int unsigned block = 0; block < WORD_COLS / 2; block++) begin
      word_block[block] = encode_pair(slot_word[2*block], slot_word[2*block+1]);
    end
    link_line = link_block(link_char(slot_link));
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      plain[lane] = ({$bits(plain_t) {slot_char[lane]}} & link_line) |
          ({$bits(plain_t) {slot_bond_head[lane]}} & bond_head(lane)) |
          ({$bits(plain_t) {slot_bond_tail[lane]}} & BOND_TAIL) |
          ({$bits(plain_t) {slot_quiet[lane]}} & IDLE_BLOCK);
      for (int unsigned block = 0; block < WORD_COLS / 2; block++) begin
        plain[lane] = plain[lane] | ({$bits(plain_t) {slot_pick[lane][block]}} & word_block[block]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAW loop
  // ---------------------------------------------------------------------------
  // A looped block keeps its received sync header, even a 00 or 11 one, and a
  // lane with no block to loop sends IDLE.
  logic [NUM_LANES-1:0][BLOCK_BITS-1:0] line_out;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      line_out[lane] = {plain[lane].payload, plain[lane].ctrl ? SYNC_CTRL : SYNC_DATA};
      if (loop_active) begin
        line_out[lane] = loop_send[lane] ? loop_plain[lane] : {{8{CHAR_IDLE}}, SYNC_CTRL};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plain block register
  // ---------------------------------------------------------------------------
  // The encode, lane select and loop select take one cycle and the scrambler
  // the next, so neither shares a cycle with the other. The register resets to
  // IDLE on every lane, the block that the slot holds in reset.
  localparam logic [BLOCK_BITS-1:0] IDLE_LINE = {{8{CHAR_IDLE}}, SYNC_CTRL};

  logic [NUM_LANES-1:0][BLOCK_BITS-1:0] line_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      line_q <= {NUM_LANES{IDLE_LINE}};
    end else begin
      line_q <= line_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Scrambler
  // ---------------------------------------------------------------------------
  // x^58 + x^39 + 1 over the payload in transmission order. The history is the
  // last 58 scrambled bits of the lane, oldest at bit 0, read back from tx_data.
  logic [NUM_LANES-1:0][BLOCK_BITS-1:0] tx_next;

  function automatic logic [PAYLOAD_BITS-1:0] scramble(logic [PAYLOAD_BITS-1:0] data,
                                                       logic [SCRAMBLER_BITS-1:0] history);
    logic [SCRAMBLER_BITS+PAYLOAD_BITS-1:0] line;
    line = {{PAYLOAD_BITS{1'b0}}, history};
    for (int unsigned i = 0; i < PAYLOAD_BITS; i++) begin
      line[SCRAMBLER_BITS+i] = data[i] ^ line[TAP_DISTANCE+i] ^ line[i];
    end
    return line[SCRAMBLER_BITS+:PAYLOAD_BITS];
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      tx_next[lane] = {
        scramble(line_q[lane][BLOCK_BITS-1:2], tx_data[lane][BLOCK_BITS-1-:SCRAMBLER_BITS]),
        line_q[lane][1:0]
      };
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tx_data <= '0;
    end else begin
      tx_data <= tx_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_slot_block_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   (slot_link == LINK_NONE && slot_lanes == LANES_X4) ||
                   (slot_link inside {LINK_IDLE, LINK_XOFF, LINK_XON, LINK_CLEAR})
                   |-> slot_blk == 2'd0);

  a_bond_blocks :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   slot_link == LINK_BOND |-> slot_blk <= 2'd1);

  // The plan sends what the lane mode, block and link of the slot select
  plain_t [NUM_LANES-1:0] plain_by_slot;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      automatic logic       active;
      automatic logic [1:0] index;
      unique case (slot_lanes)
        LANES_X4: begin
          active = 1'b1;
          index  = 2'(lane);
        end
        LANES_X2: begin
          active = lane < 2;
          index  = {slot_blk[0], 1'(lane)};
        end
        default: begin
          active = lane == 0;
          index  = slot_blk;
        end
      endcase
      if (!active) begin
        plain_by_slot[lane] = IDLE_BLOCK;
      end else if (slot_link == LINK_NONE) begin
        plain_by_slot[lane] = word_block[index];
      end else if (slot_link == LINK_BOND) begin
        plain_by_slot[lane] = slot_blk[0] ? BOND_TAIL : bond_head(lane);
      end else begin
        plain_by_slot[lane] = link_line;
      end
    end
  end

  a_plan_of_slot :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) plain == plain_by_slot);

  logic [NUM_LANES-1:0] plan_single;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      plan_single[lane] = $onehot(
          {
            slot_pick[lane],
            slot_char[lane],
            slot_bond_head[lane],
            slot_bond_tail[lane],
            slot_quiet[lane]
          }
      );
    end
  end

  a_plan_one_hot :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) &plan_single);

  a_slot_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(
      slot_link
  ) && !$isunknown(
      slot_blk
  ) && !$isunknown(
      slot_lanes
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
