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
  // the control bits of its level need.
  localparam int unsigned COUNT_SPLIT = 5;
  localparam int unsigned PREFIX_SPLIT = 4;
  localparam int unsigned STEPS = 4;

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  // Step 0 counts the deep nodes and step 1 the shallow ones. Step 2 finds
  // the counts below the shallow nodes and their controls, step 3 the rest.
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
  logic [LEVELS-1:0][HALF_CHANS-1:0] ctrl_d;

  for (genvar d = 0; d <= LEVELS; d++) begin : g_depth
    localparam int unsigned W = LEVELS + 1 - d;
    localparam int unsigned NODES = 1 << d;

    logic [W-1:0] node_count[NODES];
    logic [W-1:0] node_below[NODES];

    for (genvar i = 0; i < NODES; i++) begin : g_node

      // Block count
      if (d == LEVELS) begin : g_leaf
        assign node_count[i] = held_sel[i];
      end else begin : g_sum
        logic [W-1:0] lower;
        logic [W-1:0] upper;
        logic [W-1:0] sum;
        logic [W-1:0] count_q;

        if (d + 1 == LEVELS) begin : g_from_leaves
          assign lower = W'(held_sel[2*i]);
          assign upper = W'(held_sel[2*i+1]);
        end else if (d + 1 == COUNT_SPLIT) begin : g_from_register
          assign lower = W'(g_depth[d+1].g_node[2*i].g_sum.count_q);
          assign upper = W'(g_depth[d+1].g_node[2*i+1].g_sum.count_q);
        end else begin : g_from_sum
          assign lower = W'(g_depth[d+1].g_node[2*i].g_sum.sum);
          assign upper = W'(g_depth[d+1].g_node[2*i+1].g_sum.sum);
        end

        assign sum = lower + upper;

        always_ff @(posedge core_clk) begin
          if (d >= COUNT_SPLIT ? step_q[0] : step_q[1]) begin
            count_q <= sum;
          end
        end

        assign node_count[i] = count_q;
      end

      // Count below the block
      if (d == 0) begin : g_root
        assign node_below[i] = '0;
      end else begin : g_child
        logic [W-1:0] parent;
        logic [W-1:0] sibling;

        if (d - 1 == PREFIX_SPLIT) begin : g_from_register
          assign parent = g_depth[d-1].g_node[i/2].g_split.below_q;
        end else begin : g_from_parent
          assign parent = g_depth[d-1].node_below[i/2][W-1:0];
        end

        if (i % 2 == 0) begin : g_lower
          assign sibling = '0;
        end else begin : g_upper
          assign sibling = node_count[i-1];
        end

        assign node_below[i] = parent + sibling;
      end

      if (d == PREFIX_SPLIT) begin : g_split
        logic [W-2:0] below_q;

        always_ff @(posedge core_clk) begin
          if (step_q[2]) begin
            below_q <= node_below[i][W-2:0];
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

        logic [LEVEL-1:0] start_count;
        logic [LEVEL-1:0] middle_count;
        logic             wrap;

        if (d == PREFIX_SPLIT) begin : g_from_register
          assign start_count = g_split.below_q;
        end else begin : g_from_prefix
          assign start_count = node_below[i][LEVEL-1:0];
        end
        assign middle_count = g_depth[d+1].node_below[2*i+1];
        assign wrap         = start_count[LEVEL-1] ^ middle_count[LEVEL-1];

        if (LEVEL == 1) begin : g_pair
          // A pair swaps when its lower channel is selected with an odd count
          // below it, or is unselected with an even count below it.
          assign ctrl_d[0][i] = wrap ? start_count[0] : !middle_count[0];
        end else begin : g_block
          logic [HALF-1:0] swap;

          always_comb begin
            for (int unsigned p = 0; p < HALF; p++) begin
              logic after_start;
              logic before_end;
              logic lower_selected;

              after_start = !((LEVEL - 1)'(p) < start_count[LEVEL-2:0]);
              before_end = (LEVEL - 1)'(p) < middle_count[LEVEL-2:0];
              lower_selected = wrap ? (after_start || before_end) : (after_start && before_end);
              if (lower_selected) begin
                swap[p] = start_count[LEVEL-1] ^ !after_start;
              end else begin
                swap[p] = !(middle_count[LEVEL-1] ^ before_end);
              end
            end
          end

          assign ctrl_d[LEVEL-1][i*HALF+:HALF] = swap;
        end
      end
    end
  end

  assign count = g_depth[0].node_count[0];

  always_ff @(posedge core_clk) begin
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      if (LEVELS - level < PREFIX_SPLIT ? step_q[2] : step_q[3]) begin
        ctrl[level-1] <= ctrl_d[level-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read the reset as data, which lint reports as mixed use
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge core_clk) disable iff (!core_rst_n) start |-> !busy);
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !$isunknown(step_q));
  assert property (@(posedge core_clk) disable iff (!core_rst_n) done |-> !$isunknown(count));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
