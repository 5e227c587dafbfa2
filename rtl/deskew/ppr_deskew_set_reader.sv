// =============================================================================
// ppr_deskew_set_reader.sv : lane positions, BOND sets and set reads
// =============================================================================
module ppr_deskew_set_reader
  import ppr_pkg::*;
#(
    parameter  type         entry_t,
    parameter  type         block_cols_t,
    localparam int unsigned WORD_BLOCKS    = WORD_COLS / BLOCK_COLS,
    localparam int unsigned BLOCK_IDX_BITS = $clog2(WORD_BLOCKS),
    localparam int unsigned LANE_BITS      = $clog2(NUM_LANES)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Mode
    input logic                 mode_x1,
    input logic                 restart,
    input logic [NUM_LANES-1:0] lane_active,
    input logic [NUM_LANES-1:0] locked,

    // Lane FIFOs
    input  logic   [NUM_LANES-1:0]      overflow,
    input  logic   [NUM_LANES-1:0]      head_valid,
    input  entry_t [NUM_LANES-1:0]      head,
    input  logic   [NUM_LANES-1:0]      next_valid,
    input  entry_t [NUM_LANES-1:0]      next,
    output logic   [NUM_LANES-1:0][1:0] pop,

    // Alignment
    input  logic                                aligned_q,
    input  logic                                lane_loss,
    input  logic                                read_enable,
    input  logic [LANE_BITS-1:0]                first_lane,
    input  logic [NUM_LANES-1:0][LANE_BITS-1:0] lane_map_q,
    output logic [NUM_LANES-1:0][LANE_BITS-1:0] bond_map,
    output logic                                set_loss,
    output logic                                align_now,

    // Word assembly
    input  logic        [BLOCK_IDX_BITS-1:0] blocks_q,
    output block_cols_t [   WORD_BLOCKS-1:0] in_blocks,
    output logic                             take,
    output logic                             split,
    output link_e                            evt
);

  typedef logic [LANE_BITS-1:0] lane_idx_t;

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
  logic bond_set_good;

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
  // Set selection
  // ---------------------------------------------------------------------------
  // Only the BOND tail flag of the second entry is read
  // verilator lint_off UNUSEDSIGNAL
  entry_t first_head;
  entry_t first_next;
  // verilator lint_on UNUSEDSIGNAL
  logic   first_head_valid;
  logic   first_next_valid;
  logic   use_pos1;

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

  // ---------------------------------------------------------------------------
  // Link words of both sets
  // ---------------------------------------------------------------------------
  // Both sets are checked in parallel, so that the choice of position 1 only
  // selects between finished verdicts.
  link_e [1:0][NUM_LANES-1:0] set_link;
  logic  [1:0]                set_plain;
  logic  [1:0]                set_linked;
  logic  [1:0]                set_split;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      set_link[0][l] = head[l].link;
      set_link[1][l] = virt[l] ? head[l].link : next[l].link;
    end
    for (int unsigned s = 0; s < 2; s++) begin
      automatic logic [NUM_LANES-1:0] link_lanes = '0;
      automatic logic [NUM_LANES-1:0] same_link = '0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (lane_active[l]) begin
          link_lanes[l] = set_link[s][l] != LINK_NONE;
          same_link[l]  = set_link[s][l] == set_link[s][0];
        end
      end
      set_plain[s] = link_lanes == '0;
      set_linked[s] = !set_plain[s] && link_lanes == lane_active
                      && (same_link | ~lane_active) == '1;
      set_split[s] = !set_plain[s] && !set_linked[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Bonded read decisions
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0] pos1_single;
  logic                 bond_waiting;
  logic                 bond_seen;
  logic                 bond_all;
  logic                 head_set;
  logic                 pos1_data;
  logic                 pos1_read;
  logic                 idle_skip;
  logic                 bond_read;
  logic                 head_read;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      pos1_single[l] = virt[l] || next[l].idle_before;
    end
  end

  assign bond_waiting = (bond_wait & lane_active) != '0;
  assign bond_seen = (is_bond & lane_active) != '0;
  assign bond_all = (is_bond | ~lane_active) == '1;
  assign head_set = bonded_read && !set0_idle && !bond_waiting && !bond_seen;
  assign pos1_data = use_pos1 && !set1_idle;
  assign pos1_read = use_pos1 && (set1_idle || !set_split[1]);
  assign idle_skip = bonded_read && set0_idle && !set0_mixed && !use_pos1;
  assign bond_read    = bonded_read && !set0_idle && !bond_waiting && bond_seen && bond_all
                        && bond_set_good;
  assign head_read = head_set && !set_split[0];

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0] popping;

  always_comb begin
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
      if (bond_all && (locked | ~lane_active) == '1) begin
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
    end else begin
      // Bonded and aligned. Each pop bit is an OR of the read decisions, so
      // the late choice of position 1 passes two gates to the FIFOs.
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (lane_active[l]) begin
          pop[l][0] = pos1_read && pos1_single[l] || idle_skip && !virt[l] || head_read;
          pop[l][1] = pos1_read && !pos1_single[l] || bond_read;
          if (pos1_read) begin
            virt_used_d[l] = !virt[l] && next[l].idle_before;
          end else if (idle_skip) begin
            virt_used_d[l] = virt[l];
          end else if (bond_read || head_read) begin
            virt_used_d[l] = 1'b0;
          end
        end
      end
      set_loss = bonded_read && set0_mixed
                 || bonded_read && !set0_idle && !bond_waiting && bond_seen && !bond_read
                 || head_set && set_split[0] || pos1_data && set_split[1];
      take = head_set && set_plain[0] || pos1_data && set_plain[1];
      if (bond_read) begin
        evt = LINK_BOND;
      end else if (head_set && set_linked[0]) begin
        evt = set_link[0][0];
      end else if (pos1_data && set_linked[1]) begin
        evt = set_link[1][0];
      end
      split = blocks_q != '0 && evt != LINK_NONE;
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
  // Word slots
  // ---------------------------------------------------------------------------
  // The lane map selects first and position 1 last. x1 reads the head of the
  // first lane, which is slot 0 there because position 1 is never used.
  always_comb begin
    for (int unsigned b = 0; b < WORD_BLOCKS; b++) begin
      in_blocks[b] = (use_pos1 && !virt[lane_map_q[b]]) ? next[lane_map_q[b]].col
                                                          : head[lane_map_q[b]].col;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_pop_active_lane :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) (popping & ~lane_active) == '0);

  a_bonded_lanes_move_together :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   !mode_x1 && aligned_q && take |-> (popping | ~lane_active) == '1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
