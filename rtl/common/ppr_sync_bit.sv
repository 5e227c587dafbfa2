// =============================================================================
// ppr_sync_bit.sv : multi-flop synchronizer for one level
// =============================================================================
module ppr_sync_bit #(
    parameter int unsigned STAGES      = 2,
    parameter logic        RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d,
    output logic q
);

  if (STAGES < 2) begin : g_stages_check
    $error("ppr_sync_bit: STAGES must be at least 2");
  end

  logic [STAGES-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= {STAGES{RESET_VALUE}};
    end else begin
      stage <= {stage[STAGES-2:0], d};
    end
  end

  assign q = stage[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(q));
`endif

endmodule
