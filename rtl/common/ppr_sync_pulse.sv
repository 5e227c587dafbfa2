// =============================================================================
// ppr_sync_pulse.sv : toggle-based pulse synchronizer
// =============================================================================
module ppr_sync_pulse (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse
);

  logic dst_reset_in_src_n;
  logic src_clear_n;
  logic dst_clear_n;
  logic toggle;
  logic toggle_synced;
  logic toggle_seen;

  // ---------------------------------------------------------------------------
  // Crossing reset
  // ---------------------------------------------------------------------------
  // A reset on either side clears both halves, so the toggle and its copy
  // always restart equal and no pulse is made up after a reset. The source
  // half leaves a destination reset through a synchronizer because its toggle
  // may be asked to change at once. The destination half is released directly
  // with the source reset, which is safe because every destination flop then
  // sees its reset value at its input, and it keeps the first source pulse.
  ppr_reset_sync u_dst_reset_in_src (
      .clk   (src_clk),
      .arst_n(dst_rst_n),
      .rst_n (dst_reset_in_src_n)
  );

  assign src_clear_n = src_rst_n && dst_reset_in_src_n;
  assign dst_clear_n = dst_rst_n && src_rst_n;

  // ---------------------------------------------------------------------------
  // Source toggle
  // ---------------------------------------------------------------------------
  always_ff @(posedge src_clk or negedge src_clear_n) begin
    if (!src_clear_n) begin
      toggle <= 1'b0;
    end else if (src_pulse) begin
      toggle <= !toggle;
    end
  end

  // ---------------------------------------------------------------------------
  // Destination edge detect
  // ---------------------------------------------------------------------------
  ppr_sync_bit u_toggle_sync (
      .clk  (dst_clk),
      .rst_n(dst_clear_n),
      .d    (toggle),
      .q    (toggle_synced)
  );

  always_ff @(posedge dst_clk or negedge dst_clear_n) begin
    if (!dst_clear_n) begin
      toggle_seen <= 1'b0;
    end else begin
      toggle_seen <= toggle_synced;
    end
  end

  assign dst_pulse = toggle_synced ^ toggle_seen;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The checks read resets as data, which lint reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge src_clk) disable iff (!src_clear_n) !$isunknown(src_pulse));
  assert property (@(posedge dst_clk) disable iff (!dst_clear_n) dst_pulse |=> !dst_pulse);

`ifndef SYNTHESIS
  // Source pulses must be at least three destination cycles apart.
  int unsigned dst_edges;
  int unsigned dst_edges_at_pulse;
  logic        pulse_seen;

  always_ff @(posedge dst_clk) begin
    dst_edges <= dst_edges + 1;
  end

  always_ff @(posedge src_clk or negedge src_clear_n) begin
    if (!src_clear_n) begin
      pulse_seen <= 1'b0;
    end else if (src_pulse) begin
      pulse_seen         <= 1'b1;
      dst_edges_at_pulse <= dst_edges;
    end
  end

  assert property (@(posedge src_clk) disable iff (!src_clear_n)
    src_pulse && pulse_seen |-> dst_edges - dst_edges_at_pulse >= 3);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
