// =============================================================================
// ppr_sync_handshake.sv : four-phase request and acknowledge with held data
// =============================================================================
module ppr_sync_handshake #(
    parameter type T = logic [31:0]
) (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_valid,
    output logic src_ready,
    input  T     src_data,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_valid,
    input  logic dst_ready,
    output T     dst_data
);

  logic dst_reset_in_src_n;
  logic src_clear_n;
  logic dst_clear_n;
  logic request;
  logic request_synced;
  logic acknowledge;
  logic acknowledge_synced;
  logic start;
  T     held_data;

  // ---------------------------------------------------------------------------
  // Crossing reset
  // ---------------------------------------------------------------------------
  // A reset on either side returns both halves to idle. A transfer in flight
  // is then either lost or, when only the destination was reset, sent again.
  // The destination half is released directly with the source reset. Its
  // flops see their reset values at their inputs then, because the request
  // is still low.
  ppr_reset_sync u_dst_reset_in_src (
      .clk   (src_clk),
      .arst_n(dst_rst_n),
      .rst_n (dst_reset_in_src_n)
  );

  assign src_clear_n = src_rst_n && dst_reset_in_src_n;
  assign dst_clear_n = dst_rst_n && src_rst_n;

  // ---------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------
  assign start = src_valid && !request && !acknowledge_synced;

  always_ff @(posedge src_clk or negedge src_clear_n) begin
    if (!src_clear_n) begin
      request <= 1'b0;
    end else if (start) begin
      request <= 1'b1;
    end else if (acknowledge_synced) begin
      request <= 1'b0;
    end
  end

  // Only the held copy is read in the destination domain.
  always_ff @(posedge src_clk) begin
    if (start) begin
      held_data <= src_data;
    end
  end

  assign src_ready = request && acknowledge_synced;

  ppr_sync_bit u_acknowledge_sync (
      .clk  (src_clk),
      .rst_n(src_clear_n),
      .d    (acknowledge),
      .q    (acknowledge_synced)
  );

  // ---------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------
  ppr_sync_bit u_request_sync (
      .clk  (dst_clk),
      .rst_n(dst_clear_n),
      .d    (request),
      .q    (request_synced)
  );

  always_ff @(posedge dst_clk or negedge dst_clear_n) begin
    if (!dst_clear_n) begin
      acknowledge <= 1'b0;
    end else if (dst_valid && dst_ready) begin
      acknowledge <= 1'b1;
    end else if (!request_synced) begin
      acknowledge <= 1'b0;
    end
  end

  assign dst_valid = request_synced && !acknowledge;
  assign dst_data  = held_data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic src_stall;
  logic dst_stall;

  assign src_stall = src_valid && !src_ready;
  assign dst_stall = dst_valid && !dst_ready;

  // The checks read resets as data, which lint reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_stall |=> src_valid);
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_stall |=> $stable(src_data));
  assert property (@(posedge dst_clk) disable iff (!dst_clear_n) dst_stall |=> dst_valid);
  assert property (@(posedge dst_clk) disable iff (!dst_clear_n) dst_stall |=> $stable(dst_data));
  assert property (@(posedge src_clk) disable iff (!src_clear_n) src_ready |-> src_valid);
  assert property (@(posedge src_clk) disable iff (!src_clear_n) request |=> $stable(held_data));
  assert property (@(posedge src_clk) disable iff (!src_clear_n) !$isunknown(src_valid));
  assert property (@(posedge dst_clk) disable iff (!dst_clear_n) !$isunknown(dst_ready));
  // verilator lint_on SYNCASYNCNET

endmodule
