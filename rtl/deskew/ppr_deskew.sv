// =============================================================================
// ppr_deskew.sv : lane FIFOs, link words, BOND detection, word assembly
// =============================================================================
module ppr_deskew
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG = CFG_BUILD
) (
    input logic core_clk,
    input logic core_rst_n,

    // Lanes
    input logic   [NUM_LANES-1:0] blk_valid,
    input block_t [NUM_LANES-1:0] blk,
    input logic   [NUM_LANES-1:0] locked,

    // LINK register
    input lanes_e lanes,

    // Word stream
    output wstream_t ws,
    output logic     ws_break,

    // Alignment
    output logic aligned,
    output logic align_lost
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned FIFO_DEPTH = int'(CFG.deskew_blocks);
  localparam int unsigned WORD_BLOCKS = WORD_COLS / BLOCK_COLS;
  localparam int unsigned BLOCK_IDX_BITS = $clog2(WORD_BLOCKS);
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);

  typedef logic [LANE_BITS-1:0] lane_idx_t;
  typedef col_t [BLOCK_COLS-1:0] block_cols_t;

  // One FIFO entry: a column block, a link word, or the first block of a BOND
  // packet with its CRC verdict
  typedef struct packed {
    link_e       link;
    logic        bond_head;
    logic        bond_good;
    logic        bond_tail;
    block_cols_t col;
  } entry_t;

  // ---------------------------------------------------------------------------
  // BOND CRC
  // ---------------------------------------------------------------------------
  // The CRC of FB 07 00 LANE is affine in LANE, so it is a base value plus one
  // constant per LANE bit.
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  function automatic logic [31:0] crc32_column(logic [31:0] column);
    logic [31:0] crc = 32'hFFFF_FFFF ^ column;
    for (int unsigned step = 0; step < 32; step++) begin
      crc = {1'b0, crc[31:1]} ^ (crc[0] ? CRC_POLY : '0);
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] bond_column(logic [7:0] lane);
    return {lane, 8'h00, CMD_BOND, CHAR_SOP};
  endfunction

  function automatic logic [7:0][31:0] bond_crc_bits();
    logic [7:0][31:0] bits;
    for (int unsigned b = 0; b < 8; b++) begin
      bits[b] = crc32_column(bond_column(8'(1) << b)) ^ crc32_column(bond_column(8'h00));
    end
    return bits;
  endfunction

  localparam logic [31:0] BOND_CRC_BASE = crc32_column(bond_column(8'h00));
  localparam logic [7:0][31:0] BOND_CRC_BITS = bond_crc_bits();

  function automatic logic [31:0] bond_crc(logic [7:0] lane);
    logic [31:0] crc = BOND_CRC_BASE;
    for (int unsigned b = 0; b < 8; b++) begin
      crc ^= BOND_CRC_BITS[b] & {32{lane[b]}};
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  // The LINK value is registered before use, and value 3 acts as x1. Bonded
  // alignment is not built yet, so x2 and x4 keep every lane FIFO empty and
  // stay unaligned.
  logic                 mode_x1_q;
  logic                 mode_before_q;
  logic                 mode_change;
  logic [NUM_LANES-1:0] lane_active;

  assign mode_change = mode_x1_q != mode_before_q;
  assign lane_active = mode_x1_q ? NUM_LANES'(1) : '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mode_x1_q     <= 1'b1;
      mode_before_q <= 1'b1;
    end else begin
      mode_x1_q     <= lanes == LANES_X1 || lanes == lanes_e'(2'd3);
      mode_before_q <= mode_x1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane FIFOs
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0] head_valid;
  entry_t [NUM_LANES-1:0] head;
  logic [NUM_LANES-1:0] next_valid;
  entry_t [NUM_LANES-1:0] next;
  logic [NUM_LANES-1:0] overflow;
  logic [NUM_LANES-1:0][1:0] pop;
  logic [NUM_LANES-1:0] popping;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    entry_t entry;
    logic   is_block;
    logic   is_link;

    // IDLE blocks are dropped here
    always_comb begin
      is_block = blk[lane].link == LINK_NONE;
      is_link = blk[lane].link inside {LINK_XOFF, LINK_XON, LINK_CLEAR};
      entry.link = is_link ? blk[lane].link : LINK_NONE;
      entry.col = blk[lane].col;
      entry.bond_head = is_block && blk[lane].col[0].kind == COL_S
                        && blk[lane].col[0].data[15:8] == CMD_BOND
                        && blk[lane].col[0].data[23:16] == 8'h00
                        && blk[lane].col[1].kind == COL_D;
      entry.bond_good = blk[lane].col[1].data == bond_crc(blk[lane].col[0].data[31:24]);
      entry.bond_tail = is_block && blk[lane].col[0].kind == COL_T
                        && blk[lane].col[1].kind == COL_P;
    end

    ppr_deskew_fifo #(
        .T    (entry_t),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .core_clk  (core_clk),
        .core_rst_n(core_rst_n),
        .flush     (!locked[lane] || !lane_active[lane] || mode_change),
        .wr_valid  (blk_valid[lane] && (is_block || is_link) && locked[lane] && lane_active[lane]),
        .wr_data   (entry),
        .overflow  (overflow[lane]),
        .head_valid(head_valid[lane]),
        .head      (head[lane]),
        .next_valid(next_valid[lane]),
        .next      (next[lane]),
        .pop       (pop[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Lane map
  // ---------------------------------------------------------------------------
  // Physical lane of each logical lane. In x1 logical lane 0 is lane 0.
  lane_idx_t [NUM_LANES-1:0] lane_map_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_map_q[l] <= lane_idx_t'(l);
      end
    end else if (mode_change) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_map_q[l] <= lane_idx_t'(l);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------
  // In x1 the lane is aligned while it is locked. Losing lock or an overflow
  // while aligned is a loss of alignment.
  lane_idx_t first_lane;
  logic      aligned_q;
  logic      loss;
  logic      read_enable;

  assign first_lane  = lane_map_q[0];
  assign loss        = aligned_q && (!locked[first_lane] || overflow[first_lane]);
  assign read_enable = aligned_q && mode_x1_q && !mode_change && !loss;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aligned_q <= 1'b0;
    end else begin
      aligned_q <= mode_x1_q && !mode_change && locked[first_lane] && !loss;
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------
  // A link word or a BOND packet inside a word is a split set. The partial
  // word is dropped and the stream is broken.

  // Only the BOND tail flag of the second entry is read
  // verilator lint_off UNUSEDSIGNAL
  entry_t                           first_head;
  entry_t                           first_next;
  // verilator lint_on UNUSEDSIGNAL
  logic                             first_head_valid;
  logic                             first_next_valid;
  logic        [               1:0] first_pop;
  logic                             take;
  logic                             split;
  link_e                            evt;
  logic        [BLOCK_IDX_BITS-1:0] blocks_q;
  block_cols_t [   WORD_BLOCKS-2:0] partial_q;

  assign first_head       = head[first_lane];
  assign first_next       = next[first_lane];
  assign first_head_valid = head_valid[first_lane];
  assign first_next_valid = next_valid[first_lane];

  always_comb begin
    first_pop = 2'd0;
    take      = 1'b0;
    split     = 1'b0;
    evt       = LINK_NONE;
    if (read_enable && first_head_valid) begin
      if (first_head.link != LINK_NONE) begin
        first_pop = 2'd1;
        evt       = first_head.link;
        split     = blocks_q != '0;
      end else if (first_head.bond_head) begin
        // The first BOND block waits until the block behind it is known
        if (first_next_valid && first_next.bond_tail) begin
          first_pop = 2'd2;
          split     = blocks_q != '0;
          if (first_head.bond_good && first_head.col[0].data[31:24] == 8'h00) begin
            evt = LINK_BOND;
          end
        end else if (first_next_valid) begin
          first_pop = 2'd1;
          take      = 1'b1;
        end
      end else begin
        first_pop = 2'd1;
        take      = 1'b1;
      end
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      pop[l]     = (lane_idx_t'(l) == first_lane) ? first_pop : 2'd0;
      popping[l] = pop[l] != 2'd0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      blocks_q <= '0;
    end else if (!read_enable || split) begin
      blocks_q <= '0;
    end else if (take) begin
      blocks_q <= blocks_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (take && blocks_q != BLOCK_IDX_BITS'(WORD_BLOCKS - 1)) begin
      partial_q[blocks_q] <= first_head.col;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic  word_done;
  logic  ws_valid_q;
  link_e ws_evt_q;
  word_t ws_word_q;

  assign word_done = take && blocks_q == BLOCK_IDX_BITS'(WORD_BLOCKS - 1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ws_valid_q <= 1'b0;
      ws_evt_q   <= LINK_NONE;
      ws_break   <= 1'b0;
      align_lost <= 1'b0;
    end else begin
      ws_valid_q <= word_done;
      ws_evt_q   <= evt;
      ws_break   <= split || (aligned_q && (loss || mode_change));
      align_lost <= loss;
    end
  end

  always_ff @(posedge core_clk) begin
    if (word_done) begin
      for (int unsigned b = 0; b < WORD_BLOCKS - 1; b++) begin
        ws_word_q[b*BLOCK_COLS+:BLOCK_COLS] <= partial_q[b];
      end
      ws_word_q[(WORD_BLOCKS-1)*BLOCK_COLS+:BLOCK_COLS] <= first_head.col;
    end
  end

  assign ws.valid = ws_valid_q;
  assign ws.word  = ws_word_q;
  assign ws.evt   = ws_evt_q;
  assign aligned  = aligned_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic lane_map_is_permutation();
    logic [NUM_LANES-1:0] seen = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      seen[lane_map_q[l]] = 1'b1;
    end
    return &seen;
  endfunction

  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_events_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   ws.evt inside {LINK_NONE, LINK_XOFF, LINK_XON, LINK_CLEAR, LINK_BOND});

  a_words_when_aligned :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ws.valid |-> aligned);

  a_one_item_per_cycle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   !(ws.valid && ws.evt != LINK_NONE));

  a_lost_when_aligned :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   align_lost |-> !aligned && ws_break);

  a_no_overflow_in_x1 :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) mode_x1_q |-> overflow == '0);

  a_pop_active_lane :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (popping & ~lane_active) == '0);

  a_lane_map_permutation :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) lane_map_is_permutation());

  a_bonded_unaligned :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !mode_before_q |-> !aligned);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
