// =============================================================================
// ppr_reset_hold.sv : hold a far reset until it has acted
// =============================================================================
// A reset that is low from power-up acts on a flop only at that flop's own
// clock edge, and the far clock may first run after the near reset has ended.
// The far side is therefore held in reset until it has been sampled low, and
// is ready only once it is then seen to rise.
module ppr_reset_hold (
    input  logic clk,
    input  logic rst_n,
    input  logic far_rst_n,
    output logic hold_n,
    output logic far_ready
);

  logic far_seen;
  logic seen_low_q;
  logic hold_n_q;
  logic far_ready_q;

  // Far reset in this clock
  ppr_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_far_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (far_rst_n),
      .q    (far_seen)
  );

  // The hold drives a reset only, so its state is kept twice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_n_q    <= 1'b0;
      seen_low_q  <= 1'b0;
      far_ready_q <= 1'b0;
    end else begin
      if (!far_seen) begin
        hold_n_q   <= 1'b1;
        seen_low_q <= 1'b1;
      end
      if (seen_low_q && far_seen) begin
        far_ready_q <= 1'b1;
      end
    end
  end

  assign hold_n    = hold_n_q;
  assign far_ready = far_ready_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) far_ready_q |-> seen_low_q);
  assert property (@(posedge clk) disable iff (!rst_n) far_ready_q |=> far_ready_q);
`endif

endmodule
