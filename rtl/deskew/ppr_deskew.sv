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

  lanes_e                 mode_q;
  lanes_e                 mode_before_q;
  logic                   mode_x1;
  logic                   hold_q;
  logic                   restart;
  logic   [NUM_LANES-1:0] lane_active;
  logic   [NUM_LANES-1:0] lane_active_before;

  assign mode_x1            = mode_q == LANES_X1;
  assign restart            = mode_q != mode_before_q || hold_q;
  assign lane_active        = mode_lanes(mode_q);
  assign lane_active_before = mode_lanes(mode_before_q);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mode_q        <= LANES_X1;
      mode_before_q <= LANES_X1;
      hold_q        <= 1'b0;
    end else begin
      mode_q        <= (lanes inside {LANES_X2, LANES_X4}) ? lanes : LANES_X1;
      mode_before_q <= mode_q;
      hold_q        <= hold;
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
  logic   [NUM_LANES-1:0]      popping;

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
  // Lane positions
  // ---------------------------------------------------------------------------
  // Position 0 of a lane is its unused deletion mark or else its head, and
  // position 1 the entry after that. A set is the same position on every
  // active lane.
  logic [NUM_LANES-1:0] virt_used_q;
  logic [NUM_LANES-1:0] virt_used_d;
  logic [NUM_LANES-1:0] virt;
  logic [NUM_LANES-1:0] pos0_idle;
  logic [NUM_LANES-1:0] pos0_control;
  logic [NUM_LANES-1:0] pos1_valid;
  logic [NUM_LANES-1:0] pos1_idle;
  logic [NUM_LANES-1:0] pos1_bond;
  logic [NUM_LANES-1:0] pos1_control;
  logic [NUM_LANES-1:0] is_bond;
  logic [NUM_LANES-1:0] bond_wait;
  logic [NUM_LANES-1:0] bond_good;
  logic [NUM_LANES-1:0] lane_ok;

  function automatic logic is_control(link_e link, logic bond_head);
    return bond_head || link inside {LINK_XOFF, LINK_XON, LINK_CLEAR};
  endfunction

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      virt[l] = head_valid[l] && head[l].idle_before && !virt_used_q[l];
      pos0_idle[l] = virt[l] || head[l].link == LINK_IDLE;
      pos1_valid[l] = virt[l] ? head_valid[l] : next_valid[l];
      pos1_idle[l]  = virt[l] ? head[l].link == LINK_IDLE
                              : next[l].idle_before || next[l].link == LINK_IDLE;
      pos1_bond[l] = virt[l] ? head[l].bond_head : next[l].bond_head && !next[l].idle_before;
      pos0_control[l] = !virt[l] && is_control(head[l].link, head[l].bond_head);
      pos1_control[l] = virt[l] ? is_control(head[l].link, head[l].bond_head) :
          is_control(next[l].link, next[l].bond_head) && !next[l].idle_before;
      is_bond[l] = head_valid[l] && head[l].bond_head && next_valid[l] && next[l].bond_tail;
      bond_wait[l] = head_valid[l] && head[l].bond_head && !next_valid[l];
      bond_good[l] = head[l].bond_good;
      lane_ok[l] = head_valid[l] || !lane_active[l];
    end
  end

  // ---------------------------------------------------------------------------
  // BOND set check
  // ---------------------------------------------------------------------------
  // The LANE fields of the active lanes must be 0 to n-1, each once. The lane
  // map gives the physical lane of each logical lane.
  lane_idx_t [NUM_LANES-1:0] lane_map_q;
  lane_idx_t [NUM_LANES-1:0] bond_map;
  logic                      bond_set_good;

  always_comb begin
    automatic logic [NUM_LANES-1:0] seen = '0;
    automatic logic                 in_range = 1'b1;
    automatic logic                 crc_ok = 1'b1;
    for (int unsigned k = 0; k < NUM_LANES; k++) begin
      bond_map[k] = lane_active[k] ? '0 : lane_idx_t'(k);
    end
    for (int unsigned p = 0; p < NUM_LANES; p++) begin
      automatic logic [7:0] field = head[p].col[0].data[31:24];
      if (lane_active[p]) begin
        if (field >= 8'(NUM_LANES) || !lane_active[field[LANE_BITS-1:0]]) begin
          in_range = 1'b0;
        end
        seen[field[LANE_BITS-1:0]] = 1'b1;
        crc_ok &= bond_good[p];
      end
      for (int unsigned k = 0; k < NUM_LANES; k++) begin
        if (lane_active[p] && field[LANE_BITS-1:0] == lane_idx_t'(k)) begin
          bond_map[k] |= lane_idx_t'(p);
        end
      end
    end
    bond_set_good = crc_ok && in_range && seen == lane_active;
  end

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------
  // x1 is aligned while lane 0 is locked. Bonded, lost lock or an overflow on
  // an active lane, a BOND set not on every lane and a split link-word set
  // are a loss of alignment, held until the next good BOND set.
  lane_idx_t first_lane;
  logic      aligned_q;
  logic      lane_loss;
  logic      set_loss;
  logic      loss;
  logic      align_now;
  logic      read_enable;
  link_e     evt;

  assign first_lane = lane_map_q[0];
  assign lane_loss = aligned_q && ((lane_active_before & ~locked) != '0
                                   || (lane_active_before & overflow) != '0);
  assign loss = lane_loss || set_loss;
  assign read_enable = aligned_q && mode_x1 && !restart && !lane_loss;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aligned_q <= 1'b0;
    end else if (mode_x1) begin
      aligned_q <= !restart && locked[first_lane] && !loss;
    end else begin
      aligned_q <= !restart && (aligned_q && !loss || align_now);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_map_q[l] <= lane_idx_t'(l);
      end
    end else if (restart) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_map_q[l] <= lane_idx_t'(l);
      end
    end else if (!mode_x1 && (evt == LINK_BOND)) begin
      lane_map_q <= bond_map;
    end
  end

  // ---------------------------------------------------------------------------
  // Set selection
  // ---------------------------------------------------------------------------
  // Only the BOND tail flag of the second entry is read
  // verilator lint_off UNUSEDSIGNAL
  entry_t                           first_head;
  entry_t                           first_next;
  // verilator lint_on UNUSEDSIGNAL
  logic                             first_head_valid;
  logic                             first_next_valid;
  logic                             take;
  logic                             split;
  logic                             use_pos1;
  entry_t      [     NUM_LANES-1:0] data;
  block_cols_t [   WORD_BLOCKS-1:0] in_blocks;
  logic        [BLOCK_IDX_BITS-1:0] blocks_q;
  block_cols_t [   WORD_BLOCKS-2:0] partial_q;

  assign first_head       = head[first_lane];
  assign first_next       = next[first_lane];
  assign first_head_valid = head_valid[first_lane];
  assign first_next_valid = next_valid[first_lane];

  // A bonded IDLE set (any IDLE in the set, so a damaged member goes too) is
  // removed in the same cycle as the set behind it, unless that one is a BOND
  // set, so removal never costs a cycle. IDLE beside a BOND packet or another
  // link word is a split set, which only a lane out of place produces.
  logic heads_ready;
  logic set0_idle;
  logic set0_mixed;
  logic set1_ready;
  logic set1_idle;
  logic set1_bond;
  logic set1_mixed;
  logic bonded_read;

  assign heads_ready = &lane_ok;
  assign set0_idle = (pos0_idle & lane_active) != '0;
  assign set1_ready = (pos1_valid | ~lane_active) == '1;
  assign set1_idle = (pos1_idle & lane_active) != '0;
  assign set1_bond = (pos1_bond & lane_active) != '0;
  assign set0_mixed = set0_idle && (pos0_control & lane_active) != '0;
  assign set1_mixed = set1_idle && (pos1_control & lane_active) != '0;
  assign bonded_read = !mode_x1 && !restart && aligned_q && !lane_loss && heads_ready;
  assign use_pos1    = bonded_read && set0_idle && !set0_mixed && set1_ready && !set1_mixed
                       && (set1_idle || !set1_bond);

  // The entry of each lane that the data set uses
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      data[l] = (use_pos1 && !virt[l]) ? next[l] : head[l];
    end
  end

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  always_comb begin
    automatic logic [NUM_LANES-1:0] link_lanes = '0;
    automatic logic [NUM_LANES-1:0] same_link = '0;
    automatic logic                 data_set = 1'b0;
    pop         = '0;
    take        = 1'b0;
    split       = 1'b0;
    evt         = LINK_NONE;
    set_loss    = 1'b0;
    align_now   = 1'b0;
    virt_used_d = virt_used_q;

    if (mode_x1) begin
      // x1: lane 0 alone
      if (read_enable && first_head_valid) begin
        if (first_head.link != LINK_NONE) begin
          pop[first_lane] = 2'd1;
          evt             = first_head.link;
          split           = blocks_q != '0;
        end else if (first_head.bond_head) begin
          // The first BOND block waits until the block behind it is known
          if (first_next_valid && first_next.bond_tail) begin
            pop[first_lane] = 2'd2;
            split           = blocks_q != '0;
            if (first_head.bond_good && first_head.col[0].data[31:24] == 8'h00) begin
              evt = LINK_BOND;
            end
          end else if (first_next_valid) begin
            pop[first_lane] = 2'd1;
            take            = 1'b1;
          end
        end else begin
          pop[first_lane] = 2'd1;
          take            = 1'b1;
        end
      end
    end else if (!restart && !aligned_q) begin
      // Bonded search: each lane drops everything ahead of a whole BOND packet
      // and holds the packet until every active lane has one. Two entries go
      // per cycle where possible, so a backlog left from the last alignment
      // drains and no lane reaches its BOND packet late. A packet whose set
      // missed a lane is held until its FIFO overflows and is emptied, which
      // the spacing of BOND sets lets happen before the next set arrives.
      if ((is_bond | ~lane_active) == '1 && (locked | ~lane_active) == '1) begin
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          pop[l] = lane_active[l] ? 2'd2 : 2'd0;
        end
        if (bond_set_good) begin
          align_now = 1'b1;
          evt       = LINK_BOND;
        end
      end else begin
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (lane_active[l] && head_valid[l] && !is_bond[l] && !bond_wait[l]) begin
            pop[l] = (next_valid[l] && !next[l].bond_head) ? 2'd2 : 2'd1;
          end
        end
      end
      virt_used_d = '0;
    end else if (bonded_read) begin
      // Bonded and aligned
      if (set0_mixed) begin
        set_loss = 1'b1;
      end else if (set0_idle) begin
        if (use_pos1) begin
          data_set = !set1_idle;
          for (int unsigned l = 0; l < NUM_LANES; l++) begin
            if (lane_active[l]) begin
              pop[l] = (virt[l] || next[l].idle_before) ? 2'd1 : 2'd2;
              virt_used_d[l] = !virt[l] && next[l].idle_before;
            end
          end
        end else begin
          for (int unsigned l = 0; l < NUM_LANES; l++) begin
            if (lane_active[l]) begin
              pop[l] = virt[l] ? 2'd0 : 2'd1;
              virt_used_d[l] = virt[l];
            end
          end
        end
      end else if ((bond_wait & lane_active) != '0) begin
        // A BOND packet waits for its second block
      end else if ((is_bond & lane_active) != '0) begin
        if ((is_bond | ~lane_active) == '1 && bond_set_good) begin
          for (int unsigned l = 0; l < NUM_LANES; l++) begin
            pop[l] = lane_active[l] ? 2'd2 : 2'd0;
          end
          virt_used_d = '0;
          evt         = LINK_BOND;
          split       = blocks_q != '0;
        end else begin
          set_loss = 1'b1;
        end
      end else begin
        data_set = 1'b1;
      end

      // Column blocks or a link-word set
      if (data_set) begin
        for (int unsigned l = 0; l < NUM_LANES; l++) begin
          if (lane_active[l]) begin
            link_lanes[l] = data[l].link != LINK_NONE;
            same_link[l]  = data[l].link == data[0].link;
          end
        end
        if (link_lanes == '0) begin
          take = 1'b1;
        end else if (link_lanes == lane_active && (same_link | ~lane_active) == '1) begin
          evt   = data[0].link;
          split = blocks_q != '0;
        end else begin
          set_loss = 1'b1;
        end
        if (set_loss) begin
          pop         = '0;
          virt_used_d = virt_used_q;
        end else if (!use_pos1) begin
          for (int unsigned l = 0; l < NUM_LANES; l++) begin
            pop[l] = lane_active[l] ? 2'd1 : 2'd0;
          end
          virt_used_d = '0;
        end
      end
    end

    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      popping[l] = pop[l] != 2'd0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      virt_used_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (!locked[l] || !lane_active[l] || restart || overflow[l]) begin
          virt_used_q[l] <= 1'b0;
        end else begin
          virt_used_q[l] <= virt_used_d[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------
  // A link word or BOND packet inside a word is a split set. The partial word
  // is dropped and the stream is broken.
  always_comb begin
    for (int unsigned b = 0; b < WORD_BLOCKS; b++) begin
      in_blocks[b] = data[lane_map_q[b]].col;
    end
    if (mode_x1) begin
      in_blocks[0] = first_head.col;
    end
  end

  logic word_done;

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
  assert property (@(posedge core_clk) disable iff (!core_rst_n) mode_x1 |-> overflow == '0);

  a_pop_active_lane :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (popping & ~lane_active) == '0);

  a_lane_map_permutation :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) lane_map_is_permutation());

  a_x2_map_in_pair :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   mode_q == LANES_X2 && !restart |-> lane_map_q[0] < 2 && lane_map_q[1] < 2);

  a_bonded_lanes_move_together :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   !mode_x1 && aligned_q && take |-> (popping | ~lane_active) == '1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
