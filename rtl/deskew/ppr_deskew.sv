// =============================================================================
// ppr_deskew.sv : lane FIFOs, bonding, link-word sets, word assembly
// =============================================================================
module ppr_deskew
  import ppr_pkg::*;
#(
    parameter ppr_cfg_t CFG   = CFG_BUILD,
    parameter type      blk_t = block_t,
    parameter type      ws_t  = wstream_t
) (
    input logic core_clk,
    input logic core_rst_n,

    // Lanes
    input logic [NUM_LANES-1:0] blk_valid,
    input blk_t [NUM_LANES-1:0] blk,
    input logic [NUM_LANES-1:0] locked,

    // LINK register and RAW mode
    input lanes_e lanes,
    input logic   hold,

    // Word stream
    output ws_t  ws,
    output logic ws_break,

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

  // One FIFO entry: a column block, a link word, a sent IDLE (bonded only), or
  // the first block of a BOND packet with its CRC verdict. idle_before stands
  // for an IDLE that the elastic buffer deleted just ahead of the entry.
  typedef struct packed {
    link_e       link;
    logic        idle_before;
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
  // The LINK value is registered before use, and value 3 acts as x1. x2 uses
  // lanes 0 and 1. A change of LINK and every cycle of RAW mode restart the
  // link, which drops alignment without a loss.
  function automatic logic [NUM_LANES-1:0] mode_lanes(lanes_e mode);
    unique case (mode)
      LANES_X4: return NUM_LANES'(4'b1111);
      LANES_X2: return NUM_LANES'(4'b0011);
      default:  return NUM_LANES'(4'b0001);
    endcase
  endfunction

  lanes_e                 mode_next;
  lanes_e                 mode_q;
  lanes_e                 mode_before_q;
  logic                   mode_x1;
  logic                   restart;
  logic   [NUM_LANES-1:0] lane_active;
  logic   [NUM_LANES-1:0] lane_active_before;

  // The x1 flag, the active lanes and the restart fan out to every lane, so
  // they are decoded from the next mode and registered beside it.
  assign mode_next          = (lanes inside {LANES_X2, LANES_X4}) ? lanes : LANES_X1;
  assign lane_active_before = mode_lanes(mode_before_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mode_q        <= LANES_X1;
      mode_before_q <= LANES_X1;
      mode_x1       <= 1'b1;
      restart       <= 1'b0;
      lane_active   <= mode_lanes(LANES_X1);
    end else begin
      mode_q        <= mode_next;
      mode_before_q <= mode_q;
      mode_x1       <= mode_next == LANES_X1;
      restart       <= mode_next != mode_q || hold;
      lane_active   <= mode_lanes(mode_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane FIFOs
  // ---------------------------------------------------------------------------
  // x1 drops every IDLE here. Bonded lanes keep each sent IDLE and each
  // deletion mark as a position, so that IDLE sets leave all lanes together,
  // and drop the IDLE the elastic buffer inserted. An IDLE between the two
  // blocks of a BOND packet is dropped too, so the packet stays whole.
  logic   [NUM_LANES-1:0]      head_valid;
  entry_t [NUM_LANES-1:0]      head;
  logic   [NUM_LANES-1:0]      next_valid;
  entry_t [NUM_LANES-1:0]      next;
  logic   [NUM_LANES-1:0]      overflow;
  logic   [NUM_LANES-1:0][1:0] pop;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    entry_t entry;
    logic   is_block;
    logic   is_link;
    logic   keep_idle;
    logic   write;
    logic   after_bond_q;

    always_comb begin
      is_block = blk[lane].link == LINK_NONE;
      is_link = blk[lane].link inside {LINK_XOFF, LINK_XON, LINK_CLEAR};
      keep_idle = !mode_x1 && blk[lane].link == LINK_IDLE && !blk[lane].eb_insert && !after_bond_q;
      entry.link = (is_link || keep_idle) ? blk[lane].link : LINK_NONE;
      entry.idle_before = !mode_x1 && blk[lane].eb_delete && !after_bond_q;
      entry.col = blk[lane].col;
      entry.bond_head = is_block && blk[lane].col[0].kind == COL_S
                        && blk[lane].col[0].data[15:8] == CMD_BOND
                        && blk[lane].col[0].data[23:16] == 8'h00
                        && blk[lane].col[1].kind == COL_D;
      entry.bond_good = blk[lane].col[1].data == bond_crc(blk[lane].col[0].data[31:24]);
      entry.bond_tail = is_block && blk[lane].col[0].kind == COL_T
                        && blk[lane].col[1].kind == COL_P;
      write = blk_valid[lane] && (is_block || is_link || keep_idle) && locked[lane]
              && lane_active[lane];
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        after_bond_q <= 1'b0;
      end else if (!locked[lane] || restart) begin
        after_bond_q <= 1'b0;
      end else if (write) begin
        after_bond_q <= entry.bond_head;
      end
    end

    ppr_deskew_fifo #(
        .T    (entry_t),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .core_clk  (core_clk),
        .core_rst_n(core_rst_n),
        .flush     (!locked[lane] || !lane_active[lane] || restart || overflow[lane]),
        .wr_valid  (write),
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
  // Set reads and alignment
  // ---------------------------------------------------------------------------
  lane_idx_t                        first_lane;
  logic                             aligned_q;
  logic                             lane_loss;
  logic                             set_loss;
  logic                             loss;
  logic                             align_now;
  logic                             read_enable;
  link_e                            evt;
  lane_idx_t   [     NUM_LANES-1:0] lane_map_q;
  lane_idx_t   [     NUM_LANES-1:0] bond_map;
  logic                             take;
  logic                             split;
  block_cols_t [   WORD_BLOCKS-1:0] in_blocks;
  logic        [BLOCK_IDX_BITS-1:0] blocks_q;

  ppr_deskew_set_reader #(
      .entry_t     (entry_t),
      .block_cols_t(block_cols_t)
  ) u_set_reader (
      .core_clk   (core_clk),
      .core_rst_n (core_rst_n),
      .mode_x1    (mode_x1),
      .restart    (restart),
      .lane_active(lane_active),
      .locked     (locked),
      .overflow   (overflow),
      .head_valid (head_valid),
      .head       (head),
      .next_valid (next_valid),
      .next       (next),
      .pop        (pop),
      .aligned_q  (aligned_q),
      .lane_loss  (lane_loss),
      .read_enable(read_enable),
      .first_lane (first_lane),
      .lane_map_q (lane_map_q),
      .bond_map   (bond_map),
      .set_loss   (set_loss),
      .align_now  (align_now),
      .blocks_q   (blocks_q),
      .in_blocks  (in_blocks),
      .take       (take),
      .split      (split),
      .evt        (evt)
  );

  ppr_deskew_alignment u_alignment (
      .core_clk          (core_clk),
      .core_rst_n        (core_rst_n),
      .mode_q            (mode_q),
      .mode_x1           (mode_x1),
      .restart           (restart),
      .lane_active_before(lane_active_before),
      .locked            (locked),
      .overflow          (overflow),
      .set_loss          (set_loss),
      .align_now         (align_now),
      .evt               (evt),
      .bond_map          (bond_map),
      .aligned_q         (aligned_q),
      .lane_loss         (lane_loss),
      .loss              (loss),
      .read_enable       (read_enable),
      .first_lane        (first_lane),
      .lane_map_q        (lane_map_q)
  );

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------
  // A link word or BOND packet inside a word is a split set. The partial word
  // is dropped and the stream is broken.
  block_cols_t [WORD_BLOCKS-2:0] partial_q;
  logic                          word_done;

  always_comb begin
    unique case (mode_q)
      LANES_X4: word_done = take;
      LANES_X2: word_done = take && blocks_q == BLOCK_IDX_BITS'(WORD_BLOCKS - 2);
      default:  word_done = take && blocks_q == BLOCK_IDX_BITS'(WORD_BLOCKS - 1);
    endcase
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      blocks_q <= '0;
    end else if (split || restart || (mode_x1 ? !read_enable : !aligned_q || loss)) begin
      blocks_q <= '0;
    end else if (word_done) begin
      blocks_q <= '0;
    end else if (take) begin
      blocks_q <= blocks_q + (mode_x1 ? BLOCK_IDX_BITS'(1) : BLOCK_IDX_BITS'(2));
    end
  end

  always_ff @(posedge core_clk) begin
    if (take && !word_done) begin
      partial_q[blocks_q] <= in_blocks[0];
      if (!mode_x1) begin
        partial_q[blocks_q+1'b1] <= in_blocks[1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic  ws_valid_q;
  link_e ws_evt_q;
  word_t ws_word_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ws_valid_q <= 1'b0;
      ws_evt_q   <= LINK_NONE;
      ws_break   <= 1'b0;
      align_lost <= 1'b0;
    end else begin
      ws_valid_q <= word_done;
      ws_evt_q   <= evt;
      ws_break   <= split || (aligned_q && (loss || restart));
      align_lost <= loss;
    end
  end

  always_ff @(posedge core_clk) begin
    if (word_done) begin
      unique case (mode_q)
        LANES_X4: begin
          for (int unsigned b = 0; b < WORD_BLOCKS; b++) begin
            ws_word_q[b*BLOCK_COLS+:BLOCK_COLS] <= in_blocks[b];
          end
        end
        LANES_X2: begin
          ws_word_q[0+:BLOCK_COLS]            <= partial_q[0];
          ws_word_q[BLOCK_COLS+:BLOCK_COLS]   <= partial_q[1];
          ws_word_q[2*BLOCK_COLS+:BLOCK_COLS] <= in_blocks[0];
          ws_word_q[3*BLOCK_COLS+:BLOCK_COLS] <= in_blocks[1];
        end
        default: begin
          for (int unsigned b = 0; b < WORD_BLOCKS - 1; b++) begin
            ws_word_q[b*BLOCK_COLS+:BLOCK_COLS] <= partial_q[b];
          end
          ws_word_q[(WORD_BLOCKS-1)*BLOCK_COLS+:BLOCK_COLS] <= in_blocks[0];
        end
      endcase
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

  a_mode_decoded :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   mode_x1 == (mode_q == LANES_X1) && lane_active == mode_lanes(
      mode_q
  ));

  a_restart_on_change :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$past(
      !core_rst_n
  ) |-> restart == (mode_q != mode_before_q || $past(
      hold
  )));

  a_no_overflow_in_x1 :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) mode_x1 |-> overflow == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
