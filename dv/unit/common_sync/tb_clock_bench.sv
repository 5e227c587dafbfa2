// =============================================================================
// tb_clock_bench.sv : clock gate and clock mux edge checks
// =============================================================================
module tb_clock_bench (
    input  logic        clk0,
    input  logic        clk1,
    input  logic        run,
    output int unsigned checks,
    output int unsigned errors
);

  // ---------------------------------------------------------------------------
  // Clock periods, measured
  // ---------------------------------------------------------------------------
  realtime period0 = 0.0;
  realtime period1 = 0.0;
  realtime rise0 = 0.0;
  realtime fall0 = 0.0;
  realtime rise1 = 0.0;
  realtime fall1 = 0.0;

  always @(posedge clk0) begin
    if (rise0 > 0.0) period0 = $realtime - rise0;
    rise0 = $realtime;
  end

  always @(negedge clk0) fall0 = $realtime;

  always @(posedge clk1) begin
    if (rise1 > 0.0) period1 = $realtime - rise1;
    rise1 = $realtime;
  end

  always @(negedge clk1) fall1 = $realtime;

  initial begin
    checks = 0;
    errors = 0;
  end

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic en;
  logic test_en;
  logic gclk;
  logic gate_expected;

  ppr_clock_gate u_gate (
      .clk    (clk0),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // Enables change at random points of both clock phases, never on an edge.
  initial begin
    en      = 1'b0;
    test_en = 1'b0;
    forever begin
      @(clk0);
      #((0.05 + 0.9 * $urandom_range(0, 1000) / 1000.0) * (period0 > 0.0 ? period0 : 4.0) / 2.0);
      if ($urandom_range(0, 1) == 0) begin
        en = !en;
      end
      if ($urandom_range(0, 9) == 0) begin
        test_en = !test_en;
      end
    end
  end

  // The enable in force for a high phase is the one seen as clk0 rises.
  always @(posedge clk0) begin
    gate_expected = en || test_en;
    #0.001;
    checks++;
    if (gclk !== gate_expected) begin
      errors++;
      $error("clock_gate: gclk is %b after the rise, expected %b", gclk, gate_expected);
    end
  end

  always @(negedge clk0) begin
    #0.001;
    checks++;
    if (gclk !== 1'b0) begin
      errors++;
      $error("clock_gate: gclk is %b while clk is low", gclk);
    end
  end

  // Every gated edge is a clock edge.
  always @(gclk) begin
    checks++;
    if (gclk === 1'b1 && $realtime != rise0 || gclk === 1'b0 && $realtime != fall0) begin
      errors++;
      $error("clock_gate: gclk changed to %b away from a clock edge", gclk);
    end
  end

  // ---------------------------------------------------------------------------
  // Clock mux
  // ---------------------------------------------------------------------------
  logic    mux_rst_n;
  logic    sel;
  logic    clk_out;
  realtime sel_time = 0.0;
  realtime out_edge = 0.0;
  realtime mux_reset_time = 0.0;
  int unsigned switches = 0;

  ppr_clock_mux u_mux (
      .clk0   (clk0),
      .clk1   (clk1),
      .rst_n  (mux_rst_n),
      .sel    (sel),
      .clk_out(clk_out)
  );

  // Select changes at random times, some held for long, some short.
  initial begin
    mux_rst_n = 1'b0;
    sel       = 1'b0;
    #50;
    mux_rst_n = 1'b1;
    sel_time  = $realtime;
    forever begin
      if ($urandom_range(0, 3) == 0) begin
        #($urandom_range(1, 8000) / 1000.0);
      end else begin
        #($urandom_range(20000, 300000) / 1000.0);
      end
      if ($urandom_range(0, 29) == 0) begin
        mux_rst_n      = 1'b0;
        mux_reset_time = $realtime;
        #($urandom_range(1000, 20000) / 1000.0);
        mux_rst_n = 1'b1;
        sel_time  = $realtime;
      end
      sel      = !sel;
      sel_time = $realtime;
      switches++;
    end
  end

  function automatic realtime shortest_phase();
    return (period0 < period1 ? period0 : period1) / 2.0;
  endfunction

  // No high or low phase of the output is shorter than half the faster period.
  // A reset may cut the phase it lands in.
  always @(clk_out) begin
    if (period0 > 0.0 && period1 > 0.0 && out_edge > 0.0 && mux_reset_time < out_edge) begin
      checks++;
      if ($realtime - out_edge < shortest_phase() - 0.002) begin
        errors++;
        $error("clock_mux: %s phase of %0.3f ns, shortest allowed %0.3f ns",
               clk_out ? "low" : "high", $realtime - out_edge, shortest_phase());
      end
    end
    out_edge = $realtime;
  end

  // Once the select has settled, the output follows the selected clock.
  function automatic bit settled();
    return $realtime - sel_time > 4.0 * (period0 + period1) && mux_rst_n === 1'b1;
  endfunction

  always @(clk0 or clk1) begin
    #0.001;
    if (run && settled()) begin
      checks++;
      if (clk_out !== (sel ? clk1 : clk0)) begin
        errors++;
        $error("clock_mux: output %b, selected clock %0d is %b", clk_out, sel, sel ? clk1 : clk0);
      end
    end else if (mux_rst_n === 1'b0) begin
      checks++;
      if (clk_out !== 1'b0) begin
        errors++;
        $error("clock_mux: output %b in reset", clk_out);
      end
    end
  end

endmodule
