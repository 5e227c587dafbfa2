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
  logic enable0;
  logic enable1;
  logic busy0;
  logic busy1;
  logic ask0;
  logic ask1;

  // Asking
  // A side asks only while the other is not busy, so a select that flips back
  // during a switch cannot turn both sides on. A busy flop is set with its
  // side's request and cleared on the rising edge after the enable has
  // dropped, so it covers both. The other side reads it in place of the
  // falling-edge enable, because a timing estimate that takes the two clocks
  // as one would time that read as a half-cycle path.
  assign ask0 = !sel && !busy1;
  assign ask1 = sel && !busy0;

  // Clock 0 side
  // The first flop resolves the asynchronous select, the falling-edge flop
  // changes the enable only while clk0 is low. With RESET_CLK0 the reset state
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

  always_ff @(negedge clk0 or negedge rst_n) begin
    if (!rst_n) begin
      enable0 <= RESET_CLK0;
    end else begin
      enable0 <= request0;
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

  always_ff @(negedge clk1 or negedge rst_n) begin
    if (!rst_n) begin
      enable1 <= 1'b0;
    end else begin
      enable1 <= request1;
    end
  end

  assign clk_out = (clk0 && enable0) || (clk1 && enable1);

  // In the clk1 domain. High from the edge after which the next clk1 pulse
  // passes whole, low from the edge after which no clk1 pulse passes.
  assign clk1_taken = request1;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk0) disable iff (!rst_n) !(enable0 && enable1));
  assert property (@(posedge clk1) disable iff (!rst_n) !(enable0 && enable1));
  assert property (@(posedge clk0) disable iff (!rst_n) (request0 || enable0) |-> busy0);
  assert property (@(posedge clk1) disable iff (!rst_n) (request1 || enable1) |-> busy1);
  assert property (@(posedge clk0) disable iff (!rst_n) !$isunknown({sel, enable0, enable1}));
  assert property (@(posedge clk1) disable iff (!rst_n) !$isunknown({sel, enable0, enable1}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
