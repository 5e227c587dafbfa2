// =============================================================================
// ppr_tb_clock.sv : clock source with a ppm offset
// =============================================================================
module ppr_tb_clock #(
    parameter real PERIOD_PS = 2560.0
) (
    input     bit   enable,
    input var real  ppm,
    input var real  phase_ps,
    output    logic clk
);

  // Edges fall on whole picoseconds; the fraction is carried so that the
  // average period keeps the offset.
  initial begin
    real    edge_ps;
    longint now_ps;
    longint target_ps;

    clk = 1'b0;
    wait (enable);
    now_ps  = longint'($realtime * 1000.0);
    edge_ps = real'(now_ps) + phase_ps;
    forever begin
      edge_ps += PERIOD_PS / (1.0 + ppm * 1.0e-6) / 2.0;
      target_ps = longint'(edge_ps);
      if (target_ps > now_ps) #((target_ps - now_ps) * 1ps);
      now_ps = target_ps;
      if (enable) clk = ~clk;
      else clk = 1'b0;
    end
  end

endmodule
