// =============================================================================
// tb_sync_pulse_bench.sv : pulse synchronizer with a pulse scoreboard
// =============================================================================
module tb_sync_pulse_bench (
    input  logic        src_clk,
    input  logic        src_rst_n,
    input  logic        src_release_next,
    input  logic        dst_clk,
    input  logic        dst_rst_n,
    input  logic        run,
    output int unsigned checks,
    output int unsigned errors
);

  logic src_pulse;
  logic dst_pulse;

  ppr_sync_pulse u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

  // ---------------------------------------------------------------------------
  // Clock periods, measured
  // ---------------------------------------------------------------------------
  realtime src_period = 10.0;
  realtime dst_period = 10.0;
  realtime src_last_edge = 0.0;
  realtime dst_last_edge = 0.0;

  always @(posedge src_clk) begin
    if (src_last_edge > 0.0) src_period = $realtime - src_last_edge;
    src_last_edge = $realtime;
  end

  always @(posedge dst_clk) begin
    if (dst_last_edge > 0.0) dst_period = $realtime - dst_last_edge;
    dst_last_edge = $realtime;
  end

  // ---------------------------------------------------------------------------
  // Source driver
  // ---------------------------------------------------------------------------
  // A pulse is sampled one source edge after it is driven. Pulses are kept
  // three destination periods apart, and none is sent while the crossing is
  // still held in reset after a destination reset.
  realtime     pending               [$];
  realtime     last_sample = -1000.0;
  int unsigned dst_up_edges = 0;
  int unsigned sent = 0;
  int unsigned received = 0;

  function automatic bit spacing_ok();
    return $realtime + src_period - last_sample >= 3.0 * dst_period + 0.1;
  endfunction

  always @(posedge src_clk) begin
    dst_up_edges = dst_rst_n ? dst_up_edges + 1 : 0;
  end

  always @(posedge src_clk or negedge src_rst_n or negedge dst_rst_n) begin
    if (!src_rst_n || !dst_rst_n) begin
      pending.delete();
      src_pulse <= 1'b0;
      // First cycle after the source reset ends
      if (src_rst_n == 1'b0 && dst_rst_n && src_release_next && dst_up_edges >= 3 && spacing_ok()
          && $urandom_range(
              0, 1
          ) == 0) begin
        src_pulse <= 1'b1;
        last_sample = $realtime + src_period;
        pending.push_back(last_sample);
        sent++;
      end
    end else begin
      src_pulse <= 1'b0;
      if (run && dst_up_edges >= 3 && spacing_ok() && $urandom_range(0, 2) == 0) begin
        src_pulse <= 1'b1;
        last_sample = $realtime + src_period;
        pending.push_back(last_sample);
        sent++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination check
  // ---------------------------------------------------------------------------
  function automatic realtime latency_limit();
    return 6.0 * dst_period + 2.0 * src_period;
  endfunction

  initial begin
    checks = 0;
    errors = 0;
  end

  always @(posedge dst_clk) begin
    if (dst_pulse === 1'b1) begin
      checks++;
      received++;
      if (!dst_rst_n) begin
        errors++;
        $error("sync_pulse: pulse while the destination is in reset");
      end else if (pending.size() == 0) begin
        errors++;
        $error("sync_pulse: pulse with none sent");
      end else begin
        if ($realtime - pending[0] > latency_limit()) begin
          errors++;
          $error("sync_pulse: pulse took %0.3f ns", $realtime - pending[0]);
        end
        void'(pending.pop_front());
      end
    end else if (dst_pulse !== 1'b0) begin
      errors++;
      $error("sync_pulse: dst_pulse is %b", dst_pulse);
    end
    if (pending.size() > 0 && $realtime - pending[0] > latency_limit() + dst_period) begin
      errors++;
      $error("sync_pulse: pulse sampled at %0.3f ns never arrived", pending[0]);
      void'(pending.pop_front());
    end
  end

endmodule
