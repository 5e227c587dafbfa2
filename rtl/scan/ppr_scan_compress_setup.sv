// =============================================================================
// ppr_scan_compress_setup.sv : compress network controls from a selection
// =============================================================================
module ppr_scan_compress_setup
  import ppr_pkg::*;
#(
    localparam int unsigned LEVELS    = $clog2(NUM_CHANS),
    localparam int unsigned HALF_CHANS = NUM_CHANS / 2
) (
    input logic core_clk,
    input logic core_rst_n,

    // Request
    input  logic                 start,
    input  logic [NUM_CHANS-1:0] sel,
    output logic                 busy,
    output logic                 done,

    // Held result
    output logic [   NUM_CHANS-1:0]                 held_sel,
    output logic [CHAN_COUNT_W-1:0]                 count,
    output logic [      LEVELS-1:0][HALF_CHANS-1:0] ctrl
);

  // The selection is a binary tree of blocks. A node at depth d covers
  // 2^(LEVELS-d) channels and holds its count and the count of selected
  // channels below its block, both modulo 2^(LEVELS+1-d), which is all that
  // the control bits of its level need. Counts are held at COUNT_SPLIT and
  // above, counts below at PREFIX_SPLIT, and the rest is summed on the way.
  localparam int unsigned COUNT_SPLIT = 5;
  localparam int unsigned PREFIX_SPLIT = 3;
  localparam int unsigned STEPS = 5;

  // A level whose blocks hold 8 pairs or more is decoded in two steps. The
  // first writes a copy of the two counts of every block into its own
  // control bits, one copy for each group of pairs, and the second decodes
  // each pair from the copy of its group. No count then reaches more than
  // one group of pairs in a step.
  localparam int unsigned SPREAD_HALF = 8;

  function automatic int unsigned group_pairs(int unsigned copy_bits);
    return (copy_bits <= 8) ? 8 : (copy_bits <= 16) ? 16 : 32;
  endfunction

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  // Step 0 counts the nodes at COUNT_SPLIT and step 1 the shallower ones.
  // Step 2 finds the counts below the nodes down to PREFIX_SPLIT. Step 3
  // writes the copies and step 4 the controls.
  logic [STEPS-1:0] step_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], start};
    end
  end

  assign busy = |step_q;
  assign done = step_q[STEPS-1];

  always_ff @(posedge core_clk) begin
    if (start) begin
      held_sel <= sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Tree
  // ---------------------------------------------------------------------------
  logic [LEVELS-1:0][HALF_CHANS-1:0] ctrl_q;
  logic [LEVELS-1:0][HALF_CHANS-1:0] spread_d;
  logic [LEVELS-1:0][HALF_CHANS-1:0] ctrl_d;

  for (genvar d = 0; d <= LEVELS; d++) begin : g_depth
    localparam int unsigned W = LEVELS + 1 - d;
    localparam int unsigned NODES = 1 << d;

    logic [W-1:0] node_sum  [NODES];
    logic [W-1:0] node_count[NODES];
    logic [W-1:0] node_below[NODES];

    for (genvar i = 0; i < NODES; i++) begin : g_node

      // Block count
      if (d == LEVELS) begin : g_leaf
        assign node_sum[i]   = W'(held_sel[i]);
        assign node_count[i] = W'(held_sel[i]);
      end else begin : g_sum
        logic [W-1:0] lower;
        logic [W-1:0] upper;

        if (d + 1 == COUNT_SPLIT) begin : g_from_register
          assign lower = W'(g_depth[d+1].node_count[2*i]);
          assign upper = W'(g_depth[d+1].node_count[2*i+1]);
        end else begin : g_from_sum
          assign lower = W'(g_depth[d+1].node_sum[2*i]);
          assign upper = W'(g_depth[d+1].node_sum[2*i+1]);
        end

        assign node_sum[i] = lower + upper;

        // Only the counts that a later step reads are held: all of them at
        // COUNT_SPLIT, and above it the lower half of each pair and the root.
        if (d > COUNT_SPLIT) begin : g_wired
          assign node_count[i] = node_sum[i];
        end else if (d == COUNT_SPLIT || d == 0 || i % 2 == 0) begin : g_held
          logic [W-1:0] count_q;

          always_ff @(posedge core_clk) begin
            if (d == COUNT_SPLIT ? step_q[0] : step_q[1]) begin
              count_q <= node_sum[i];
            end
          end

          assign node_count[i] = count_q;
        end else begin : g_sum_only
          assign node_count[i] = node_sum[i];
        end
      end

      // Count below the block
      if (d == 0) begin : g_root
        assign node_below[i] = '0;
      end else begin : g_child
        logic [W-1:0] parent;
        logic [W-1:0] sibling;

        if (d - 1 == PREFIX_SPLIT) begin : g_from_register
          assign parent = g_depth[d-1].g_node[i/2].g_split.below_q[W-1:0];
        end else begin : g_from_parent
          assign parent = g_depth[d-1].node_below[i/2][W-1:0];
        end

        if (i % 2 == 0) begin : g_lower
          assign sibling = '0;
        end else begin : g_upper
          assign sibling = g_depth[d].node_count[i-1];
        end

        assign node_below[i] = parent + sibling;
      end

      if (d == PREFIX_SPLIT) begin : g_split
        // The top bit is read only where the node is an upper half
        // verilator lint_off UNUSEDSIGNAL
        logic [W-1:0] below_q;
        // verilator lint_on UNUSEDSIGNAL

        always_ff @(posedge core_clk) begin
          if (step_q[2]) begin
            below_q <= node_below[i];
          end
        end
      end

      // Control bits
      // At level j the network merges the two halves of every 2^j block.
      // With A and A2 the counts below the lower and the upper half, the
      // lower element at offset p is selected when p lies in the cyclic
      // range [A, A2) modulo the half size, and each element moves to the
      // half named by bit j-1 of its rank. The swap is 1 when the lower
      // element goes up or the upper element goes down.
      if (d < LEVELS) begin : g_ctrl
        localparam int unsigned LEVEL = LEVELS - d;
        localparam int unsigned HALF = 1 << (LEVEL - 1);

        // The root has no count below it and reads no start count
        // verilator lint_off UNUSEDSIGNAL
        logic [LEVEL-1:0] start_count;
        // verilator lint_on UNUSEDSIGNAL
        logic [LEVEL-1:0] middle_count;

        if (d == PREFIX_SPLIT) begin : g_start_held
          assign start_count = g_split.below_q[LEVEL-1:0];
        end else begin : g_start_prefix
          assign start_count = node_below[i][LEVEL-1:0];
        end

        if (d + 1 == PREFIX_SPLIT) begin : g_middle_held
          assign middle_count = g_depth[d+1].g_node[2*i+1].g_split.below_q;
        end else begin : g_middle_prefix
          assign middle_count = g_depth[d+1].node_below[2*i+1];
        end

        if (LEVEL == 1) begin : g_pair
          // A pair swaps when its lower channel is selected with an odd count
          // below it, or is unselected with an even count below it.
          assign spread_d[0][i] = 1'b0;
          assign ctrl_d[0][i] = start_count[0] ^ middle_count[0] ? start_count[0] : !middle_count[0];
        end else begin : g_block
          // The root has no count below it, so its copies hold one count.
          localparam int unsigned COPY_BITS = (d == 0) ? LEVEL : 2 * LEVEL;
          localparam int unsigned GROUP = HALF >= SPREAD_HALF ? group_pairs(COPY_BITS) : HALF;

          for (genvar g = 0; g < HALF / GROUP; g++) begin : g_group
            logic [LEVEL-1:0] first;
            logic [LEVEL-1:0] last;

            if (HALF >= SPREAD_HALF && d == 0) begin : g_copy_root
              assign spread_d[LEVEL-1][i*HALF+g*GROUP+:GROUP] = GROUP'(middle_count);
              assign first = '0;
              assign last = ctrl_q[LEVEL-1][i*HALF+g*GROUP+:LEVEL];
            end else if (HALF >= SPREAD_HALF) begin : g_copy
              assign spread_d[LEVEL-1][i*HALF+g*GROUP+:GROUP] = GROUP'({middle_count, start_count});
              assign first = ctrl_q[LEVEL-1][i*HALF+g*GROUP+:LEVEL];
              assign last = ctrl_q[LEVEL-1][i*HALF+g*GROUP+LEVEL+:LEVEL];
            end else begin : g_direct
              assign spread_d[LEVEL-1][i*HALF+g*GROUP+:GROUP] = '0;
              assign first = start_count;
              assign last = middle_count;
            end

            // Offsets against the two counts, split into a high part and
            // a four-bit low part so that no compare runs along the group
            localparam int unsigned LOW_W = (LEVEL - 1 > 4) ? 4 : LEVEL - 1;
            localparam int unsigned HIGH_W = LEVEL - 1 - LOW_W;
            localparam int unsigned LOWS = 1 << LOW_W;

            logic [ LOWS-1:0] first_low;
            logic [ LOWS-1:0] last_low;
            logic [GROUP-1:0] before_first;
            logic [GROUP-1:0] before_last;

            assign first_low = ~({LOWS{1'b1}} << first[LOW_W-1:0]);
            assign last_low  = ~({LOWS{1'b1}} << last[LOW_W-1:0]);

            if (HIGH_W > 0) begin : g_high
              // The root compares against a start count of zero
              // verilator lint_off UNSIGNED
              always_comb begin
                for (int unsigned p = 0; p < GROUP; p++) begin
                  logic [HIGH_W-1:0] high;

                  high = HIGH_W'((g * GROUP + p) >> LOW_W);
                  before_first[p] = high < first[LEVEL-2:LOW_W]
                      || (high == first[LEVEL-2:LOW_W] && first_low[(g*GROUP+p)%LOWS]);
                  before_last[p] = high < last[LEVEL-2:LOW_W]
                      || (high == last[LEVEL-2:LOW_W] && last_low[(g*GROUP+p)%LOWS]);
                end
              end
              // verilator lint_on UNSIGNED
            end else begin : g_low
              always_comb begin
                for (int unsigned p = 0; p < GROUP; p++) begin
                  before_first[p] = first_low[(g*GROUP+p)%LOWS];
                  before_last[p]  = last_low[(g*GROUP+p)%LOWS];
                end
              end
            end

            logic [GROUP-1:0] group_ctrl;

            always_comb begin
              for (int unsigned p = 0; p < GROUP; p++) begin
                logic wrap;
                logic after_start;
                logic before_end;
                logic lower_selected;

                wrap = first[LEVEL-1] ^ last[LEVEL-1];
                after_start = !before_first[p];
                before_end = before_last[p];
                lower_selected = wrap ? (after_start || before_end) : (after_start && before_end);
                if (lower_selected) begin
                  group_ctrl[p] = first[LEVEL-1] ^ !after_start;
                end else begin
                  group_ctrl[p] = !(last[LEVEL-1] ^ before_end);
                end
              end
            end

            assign ctrl_d[LEVEL-1][i*HALF+g*GROUP+:GROUP] = group_ctrl;
          end
        end
      end
    end
  end

  always_ff @(posedge core_clk) begin
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      if (step_q[3] && (1 << (level - 1)) >= SPREAD_HALF) begin
        ctrl_q[level-1] <= spread_d[level-1];
      end else if (step_q[4]) begin
        ctrl_q[level-1] <= ctrl_d[level-1];
      end
    end
  end

  assign ctrl  = ctrl_q;
  assign count = g_depth[0].node_count[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) start |-> !busy);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(step_q));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) done |-> !$isunknown(count));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) done |=> !$isunknown(ctrl));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !busy |=> $stable(ctrl));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
