// =============================================================================
// ppr_scan_expand_ctrl.sv : butterfly controls for the all-groups mask
// =============================================================================
module ppr_scan_expand_ctrl
  import ppr_pkg::*;
#(
    localparam int unsigned EXPAND_STAGES = $clog2(NUM_CHANS),
    localparam int unsigned PAIRS         = NUM_CHANS / 2
) (
    input logic core_clk,
    input logic core_rst_n,

    // Restart after a table write; the mask is read from the next cycle on
    input logic                 start,
    input logic [NUM_CHANS-1:0] mask,

    output logic [EXPAND_STAGES-1:0][PAIRS-1:0] swap,
    output logic                                busy
);

  localparam int unsigned CHUNK = 32;
  localparam int unsigned CHUNKS = NUM_CHANS / CHUNK;
  localparam int unsigned STEP_W = $clog2(CHUNKS) + 1;
  localparam int unsigned PREFIX_W = EXPAND_STAGES;
  localparam int unsigned LOCAL_W = $clog2(CHUNK) + 1;

  // A prefix count is kept only at the block midpoints of each stage, modulo
  // the block size of that stage: 2^s values of (9 - s) bits for stage s.
  function automatic int unsigned mid_width(int unsigned stage);
    return EXPAND_STAGES - stage;
  endfunction

  function automatic int unsigned mid_offset(int unsigned stage);
    int unsigned offset;
    offset = 0;
    for (int unsigned s = 0; s < stage; s++) begin
      offset += (1 << s) * mid_width(s);
    end
    return offset;
  endfunction

  function automatic int unsigned trailing_zeros(int unsigned value);
    int unsigned count;
    count = 0;
    while (count < 31 && value[count] == 1'b0) begin
      count++;
    end
    return count;
  endfunction

  localparam int unsigned MID_BITS = mid_offset(EXPAND_STAGES);

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  // Steps 0 to CHUNKS-1 fetch the mask one chunk at a time, steps 1 to CHUNKS
  // count the chunk fetched the step before, step CHUNKS+1 spreads the two
  // counts of every block over its control bits, and step CHUNKS+2 turns
  // them into controls.
  logic [  STEP_W-1:0] step_q;
  logic                busy_q;
  logic [PREFIX_W-1:0] base_q;
  logic                fetch_step;
  logic                scan_step;
  logic [  CHUNKS-1:0] scan_chunk_q;
  logic                block_step;
  logic                ctrl_step;
  logic [   CHUNK-1:0] chunk_bits;

  assign fetch_step = busy_q && step_q < STEP_W'(CHUNKS);
  assign scan_step  = scan_chunk_q != '0;

  always_ff @(posedge core_clk) begin
    if (fetch_step) begin
      chunk_bits <= mask[step_q[$clog2(CHUNKS)-1:0]*CHUNK+:CHUNK];
    end
  end

  // The chunk counted in each step, and the last two steps, are decoded a
  // step ahead, because each of them loads many registers.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scan_chunk_q <= '0;
      block_step   <= 1'b0;
      ctrl_step    <= 1'b0;
    end else if (start) begin
      scan_chunk_q <= '0;
      block_step   <= 1'b0;
      ctrl_step    <= 1'b0;
    end else begin
      scan_chunk_q <= {scan_chunk_q[CHUNKS-2:0], busy_q && step_q == '0};
      block_step   <= busy_q && step_q == STEP_W'(CHUNKS);
      ctrl_step    <= block_step;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      step_q <= '0;
      busy_q <= 1'b0;
      base_q <= '0;
    end else if (start) begin
      step_q <= '0;
      busy_q <= 1'b1;
      base_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + 1'b1;
      busy_q <= !ctrl_step;
      if (scan_step) begin
        base_q <= base_q + PREFIX_W'($countones(chunk_bits));
      end
    end
  end

  assign busy = busy_q;

  // ---------------------------------------------------------------------------
  // Prefix counts of one chunk
  // ---------------------------------------------------------------------------
  logic [CHUNK-1:0][ LOCAL_W-1:0] local_count;
  logic [CHUNK-1:0][PREFIX_W-1:0] prefix;

  // Kogge-Stone over the chunk, exclusive at the output
  localparam int unsigned SCAN_LEVELS = $clog2(CHUNK);

  logic [SCAN_LEVELS:0][CHUNK-1:0][LOCAL_W-1:0] scan_sum;

  for (genvar bit_idx = 0; bit_idx < CHUNK; bit_idx++) begin : g_leaf
    assign scan_sum[0][bit_idx] = LOCAL_W'(chunk_bits[bit_idx]);
  end

  for (genvar level = 1; level <= SCAN_LEVELS; level++) begin : g_level
    localparam int unsigned DIST = 1 << (level - 1);
    for (genvar bit_idx = 0; bit_idx < CHUNK; bit_idx++) begin : g_bit
      if (bit_idx >= DIST) begin : g_add
        assign scan_sum[level][bit_idx] = scan_sum[level-1][bit_idx] + scan_sum[level-1][bit_idx-DIST];
      end else begin : g_pass
        assign scan_sum[level][bit_idx] = scan_sum[level-1][bit_idx];
      end
    end
  end

  always_comb begin
    local_count[0] = '0;
    for (int unsigned bit_idx = 1; bit_idx < CHUNK; bit_idx++) begin
      local_count[bit_idx] = scan_sum[SCAN_LEVELS][bit_idx-1];
    end
    for (int unsigned bit_idx = 0; bit_idx < CHUNK; bit_idx++) begin
      prefix[bit_idx] = base_q + PREFIX_W'(local_count[bit_idx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Midpoint counts
  // ---------------------------------------------------------------------------
  logic [MID_BITS-1:0] mid_q;
  logic [MID_BITS-1:0] mid_d;

  for (genvar position = 1; position < NUM_CHANS; position++) begin : g_mid
    localparam int unsigned STAGE = EXPAND_STAGES - 1 - trailing_zeros(position);
    localparam int unsigned BLOCK = position >> (trailing_zeros(position) + 1);
    localparam int unsigned WIDTH = mid_width(STAGE);
    localparam int unsigned LSB = mid_offset(STAGE) + BLOCK * WIDTH;

    assign mid_d[LSB+:WIDTH] = scan_chunk_q[position/CHUNK]
        ? prefix[position%CHUNK][WIDTH-1:0] : mid_q[LSB+:WIDTH];
  end

  always_ff @(posedge core_clk) begin
    mid_q <= mid_d;
  end

  // ---------------------------------------------------------------------------
  // Controls
  // ---------------------------------------------------------------------------
  // In a block of n positions whose first input sits rotated by r = P(start)
  // and whose low half takes c = P(mid) - P(start) packed bits (P the prefix
  // count, modulo n), pair p swaps when a = (p - r) mod n satisfies
  // a[top] ^ (a mod n/2 >= c). The packed bits of the block then leave the
  // stage with the low c in the low half and the rest in the high half,
  // rotated by P(mid), which is the same problem one stage down.
  //
  // The test is taken apart so that no pair needs an adder. With h = n/2,
  // r = rh*h + rl and P(mid) = mh*h + ml, a[top] is rh ^ (p < rl), and
  // a mod h >= c holds unless p lies in the cyclic range [rl, ml) of the
  // half, or c = h, which is mh ^ rh ^ (rl > ml).
  //
  // A stage whose blocks hold 8 pairs or more is decoded in two steps. The
  // first writes a copy of r and P(mid) of every block into its own control
  // bits, one copy for each group of pairs, and the second decodes each pair
  // from the copy of its group. No count then reaches more than one group
  // of pairs in a step.
  localparam int unsigned SPREAD_HALF = 8;

  function automatic int unsigned group_pairs(int unsigned copy_bits);
    return (copy_bits <= 8) ? 8 : (copy_bits <= 16) ? 16 : 32;
  endfunction

  logic [EXPAND_STAGES-1:0][PAIRS-1:0] swap_q;
  logic [EXPAND_STAGES-1:0][PAIRS-1:0] spread_d;
  logic [EXPAND_STAGES-1:0][PAIRS-1:0] swap_d;

  for (genvar stage = 0; stage < EXPAND_STAGES; stage++) begin : g_ctrl
    localparam int unsigned HALF = (NUM_CHANS >> stage) / 2;
    localparam int unsigned WIDTH = mid_width(stage);
    localparam int unsigned MID_LSB = mid_offset(stage);

    for (genvar block = 0; block < (1 << stage); block++) begin : g_block
      // Block 0 of a spread stage has no rotation to copy
      // verilator lint_off UNUSEDSIGNAL
      logic [WIDTH-1:0] rotate;
      // verilator lint_on UNUSEDSIGNAL
      logic [WIDTH-1:0] middle;

      // P(start) is the midpoint count of an earlier stage, or zero
      if (block == 0) begin : g_first
        assign rotate = '0;
      end else begin : g_later
        localparam int unsigned START_TZ = trailing_zeros(block);
        localparam int unsigned START_STAGE = stage - 1 - START_TZ;
        localparam int unsigned START_BLOCK = block >> (START_TZ + 1);
        localparam int unsigned START_LSB = mid_offset(
            START_STAGE
        ) + START_BLOCK * mid_width(
            START_STAGE
        );
        assign rotate = mid_q[START_LSB+:WIDTH];
      end

      assign middle = mid_q[MID_LSB+block*WIDTH+:WIDTH];

      if (HALF == 1) begin : g_pair
        assign spread_d[stage][block] = 1'b0;
        assign swap_d[stage][block]   = rotate[0] ^ !(middle[0] ^ rotate[0]);
      end else begin : g_pairs
        localparam int unsigned HALF_W = WIDTH - 1;
        // Block 0 is not rotated, so its copies hold P(mid) alone.
        localparam int unsigned COPY_BITS = (block == 0) ? WIDTH : 2 * WIDTH;
        localparam int unsigned GROUP = HALF >= SPREAD_HALF ? group_pairs(COPY_BITS) : HALF;

        for (genvar g = 0; g < HALF / GROUP; g++) begin : g_group
          logic [WIDTH-1:0] first;
          logic [WIDTH-1:0] last;

          if (HALF >= SPREAD_HALF && block == 0) begin : g_copy_first
            assign spread_d[stage][block*HALF+g*GROUP+:GROUP] = GROUP'(middle);
            assign first = '0;
            assign last = swap_q[stage][block*HALF+g*GROUP+:WIDTH];
          end else if (HALF >= SPREAD_HALF) begin : g_copy
            assign spread_d[stage][block*HALF+g*GROUP+:GROUP] = GROUP'({middle, rotate});
            assign first = swap_q[stage][block*HALF+g*GROUP+:WIDTH];
            assign last = swap_q[stage][block*HALF+g*GROUP+WIDTH+:WIDTH];
          end else begin : g_direct
            assign spread_d[stage][block*HALF+g*GROUP+:GROUP] = '0;
            assign first = rotate;
            assign last = middle;
          end

          // Offsets against the two counts, split into a high part and a
          // four-bit low part so that no compare runs along the group
          localparam int unsigned LOW_W = (HALF_W > 4) ? 4 : HALF_W;
          localparam int unsigned HIGH_W = HALF_W - LOW_W;
          localparam int unsigned LOWS = 1 << LOW_W;

          logic             wrap;
          logic             full;
          logic [ LOWS-1:0] first_low;
          logic [ LOWS-1:0] last_low;
          logic [GROUP-1:0] below_start;
          logic [GROUP-1:0] below_middle;

          // Block 0 compares against a rotation of zero
          // verilator lint_off UNSIGNED
          assign wrap      = first[HALF_W-1:0] > last[HALF_W-1:0];
          assign full      = last[HALF_W] ^ first[HALF_W] ^ wrap;
          assign first_low = ~({LOWS{1'b1}} << first[LOW_W-1:0]);
          assign last_low  = ~({LOWS{1'b1}} << last[LOW_W-1:0]);

          if (HIGH_W > 0) begin : g_high
            always_comb begin
              for (int unsigned pair = 0; pair < GROUP; pair++) begin
                logic [HIGH_W-1:0] high;

                high = HIGH_W'((g * GROUP + pair) >> LOW_W);
                below_start[pair] = high < first[HALF_W-1:LOW_W]
                    || (high == first[HALF_W-1:LOW_W] && first_low[(g*GROUP+pair)%LOWS]);
                below_middle[pair] = high < last[HALF_W-1:LOW_W]
                    || (high == last[HALF_W-1:LOW_W] && last_low[(g*GROUP+pair)%LOWS]);
              end
            end
          end else begin : g_low
            always_comb begin
              for (int unsigned pair = 0; pair < GROUP; pair++) begin
                below_start[pair]  = first_low[(g*GROUP+pair)%LOWS];
                below_middle[pair] = last_low[(g*GROUP+pair)%LOWS];
              end
            end
          end
          // verilator lint_on UNSIGNED

          logic [GROUP-1:0] group_swap;

          always_comb begin
            for (int unsigned pair = 0; pair < GROUP; pair++) begin
              logic in_range;

              in_range = wrap ? !below_start[pair] || below_middle[pair]
                  : !below_start[pair] && below_middle[pair];
              group_swap[pair] = first[HALF_W] ^ below_start[pair] ^ (!full && !in_range);
            end
          end

          assign swap_d[stage][block*HALF+g*GROUP+:GROUP] = group_swap;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      swap_q <= '0;
    end else begin
      for (int unsigned stage = 0; stage < EXPAND_STAGES; stage++) begin
        if (block_step && (NUM_CHANS >> stage) / 2 >= SPREAD_HALF) begin
          swap_q[stage] <= spread_d[stage];
        end else if (ctrl_step) begin
          swap_q[stage] <= swap_d[stage];
        end
      end
    end
  end

  assign swap = swap_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  a_step_in_range :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
      busy_q |-> step_q <= STEP_W'(CHUNKS + 2));

  a_ends_after_ctrl :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) ctrl_step && !start |=> !busy_q);

  a_restarts :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) start |=> busy_q && step_q == '0);

  a_ctrl_known :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !busy_q |-> !$isunknown(swap_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
