// =============================================================================
// ppr_clock_mux.sv : glitch-free switch between two clocks
// =============================================================================
module ppr_clock_mux #(
    parameter bit RESET_CLK0 = 1'b0
) (
    input  logic clk0,
    input  logic clk1,
    input  logic rst_n,
    input  logic sel,
    output logic clk_out,
    output logic clk1_taken
);

  logic request0;
  logic request1;
  logic busy0;
  logic busy1;
  logic ask0;
  logic ask1;
  logic gate_clk0;
  logic gate_clk1;
  logic gated0;
  logic gated1;

  // Asking
  // A side asks only while the other is not busy, so a select that flips back
  // during a switch cannot turn both sides on. A busy flop is set with its
  // side's request and cleared on the rising edge after the request has
  // dropped. By then the gate's latch has taken the low request in the low
  // phase between, so busy covers every pulse that the side can still pass.
  // A select that changes inside the setup window of edges of both clocks
  // can still be taken by both sides, so it must change only while the
  // output is gated off downstream or a reset follows.
  assign ask0 = !sel && !busy1;
  assign ask1 = sel && !busy0;

  // Clock 0 side
  // The request flop resolves the asynchronous select, and the gate's latch
  // takes it in the following low phase. With RESET_CLK0 the reset state
  // passes clk0, so a reset asserted while clk0 already runs changes no flop
  // and cannot cut its pulse.
  always_ff @(posedge clk0 or negedge rst_n) begin
    if (!rst_n) begin
      request0 <= RESET_CLK0;
      busy0    <= RESET_CLK0;
    end else begin
      request0 <= ask0;
      busy0    <= ask0 || request0;
    end
  end

  // Clock 1 side
  always_ff @(posedge clk1 or negedge rst_n) begin
    if (!rst_n) begin
      request1 <= 1'b0;
      busy1    <= 1'b0;
    end else begin
      request1 <= ask1;
      busy1    <= ask1 || request1;
    end
  end

  // Gates
  // Each side passes its clock through a PDK clock gate cell, so its enable is
  // checked against the rising edge of its own clock like any flop input. A
  // side that resets off also has rst_n at the clock pin of its gate. The low
  // pin opens the latch, which takes the reset request, so the side stops at
  // once and stays off after the release even if its clock stopped high.
  if (RESET_CLK0) begin : g_clk0_free
    assign gate_clk0 = clk0;
  end else begin : g_clk0_held
    assign gate_clk0 = clk0 && rst_n;
  end
  assign gate_clk1 = clk1 && rst_n;

  ppr_clock_gate u_gate0 (
      .clk    (gate_clk0),
      .en     (request0),
      .test_en(1'b0),
      .gclk   (gated0)
  );

  ppr_clock_gate u_gate1 (
      .clk    (gate_clk1),
      .en     (request1),
      .test_en(1'b0),
      .gclk   (gated1)
  );

  assign clk_out = gated0 || gated1;

  // In the clk1 domain. High from the edge after which the next clk1 pulse
  // passes whole, low from the edge after which no clk1 pulse passes.
  assign clk1_taken = request1;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The latch of each gate holds the enable in force for the high phase.
  logic held0;
  logic held1;

  assign held0 = u_gate0.u_cell.held_enable;
  assign held1 = u_gate1.u_cell.held_enable;

  // The checks read resets as data, which lint reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk0) disable iff (!rst_n) !(held0 && held1));
  assert property (@(posedge clk1) disable iff (!rst_n) !(held0 && held1));
  assert property (@(posedge clk0) disable iff (!rst_n) (request0 || held0) |-> busy0);
  assert property (@(posedge clk1) disable iff (!rst_n) (request1 || held1) |-> busy1);
  assert property (@(posedge clk0) disable iff (!rst_n) !$isunknown({sel, held0, held1}));
  assert property (@(posedge clk1) disable iff (!rst_n) !$isunknown({sel, held0, held1}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
