// =============================================================================
// ppr_deskew_alignment.sv : bonded alignment, its loss and the lane map
// =============================================================================
module ppr_deskew_alignment
  import ppr_pkg::*;
#(
    localparam int unsigned LANE_BITS = $clog2(NUM_LANES)
) (
    input logic core_clk,
    input logic core_rst_n,

    // Mode
    input lanes_e                 mode_q,
    input logic                   mode_x1,
    input logic                   restart,
    input logic   [NUM_LANES-1:0] lane_active_before,

    // Lanes
    input logic [NUM_LANES-1:0] locked,
    input logic [NUM_LANES-1:0] overflow,

    // Set reads
    input logic                                 set_loss,
    input logic                                 align_now,
    input link_e                                evt,
    input logic  [NUM_LANES-1:0][LANE_BITS-1:0] bond_map,

    // Alignment
    output logic                                aligned_q,
    output logic                                lane_loss,
    output logic                                loss,
    output logic                                read_enable,
    output logic [LANE_BITS-1:0]                first_lane,
    output logic [NUM_LANES-1:0][LANE_BITS-1:0] lane_map_q
);

  typedef logic [LANE_BITS-1:0] lane_idx_t;

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------
  // x1 is aligned while lane 0 is locked. Bonded, lost lock or an overflow on
  // an active lane, a BOND set not on every lane and a split link-word set
  // are a loss of alignment, held until the next good BOND set.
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
  a_lane_map_permutation :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) lane_map_is_permutation());

  a_x2_map_in_pair :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
                   mode_q == LANES_X2 && !restart |-> lane_map_q[0] < 2 && lane_map_q[1] < 2);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
