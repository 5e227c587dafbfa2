// =============================================================================
// ppr_clock_gate.sv : latch-based integrated clock gate
// =============================================================================
module ppr_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  logic held_enable;

  always_latch begin
    if (!clk) begin
      held_enable = en || test_en;
    end
  end

  assign gclk = clk && held_enable;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic enable_at_rise;

  always_ff @(posedge clk) begin
    enable_at_rise <= held_enable;
  end

  // The latch is closed for the whole high phase.
  assert property (@(negedge clk) held_enable === enable_at_rise);
  assert property (@(posedge clk) !$isunknown(held_enable) |=> !$isunknown(held_enable));
`endif

endmodule
