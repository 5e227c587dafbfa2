// =============================================================================
// ppr_reset_sync.sv : reset with asynchronous assert, synchronous release
// =============================================================================
module ppr_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic arst_n,
    output logic rst_n
);

  if (STAGES < 2) begin : g_stages_check
    $error("ppr_reset_sync: STAGES must be at least 2");
  end

  // The synchronized reset also feeds flops and checks that read it as data.
  // verilator lint_off SYNCASYNCNET
  logic [STAGES-1:0] stage;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = stage[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checks read resets as data, which lint reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  // A two-state start with the reset already low has no falling edge, so the
  // reset takes hold only at the first clock edge. Both checks begin at the
  // second edge.
  assert property (@(posedge clk) ##1 !arst_n |-> !rst_n);
  // A release in the same time step as a clock edge may or may not be seen by
  // that edge, so the check allows one edge less.
  assert property (@(posedge clk) ##1 $rose(rst_n) |-> $past(arst_n, STAGES - 1));
  assert property (@(posedge clk) !$isunknown(rst_n) |=> !$isunknown(rst_n));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
