// =============================================================================
// ppr_clock_gate.sv : integrated clock gate of the PDK
// =============================================================================
module ppr_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  // The PDK cell holds the enable in a latch that is open while clk is low,
  // so synthesis and timing know the gate and time its enable.
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic enable_at_rise;

  always_ff @(posedge clk) begin
    enable_at_rise <= u_cell.held_enable;
  end

  // The latch is closed for the whole high phase.
  assert property (@(negedge clk) u_cell.held_enable === enable_at_rise);
  assert property (@(posedge clk) !$isunknown(
      u_cell.held_enable
  ) |=> !$isunknown(
      u_cell.held_enable
  ));
`endif

endmodule
