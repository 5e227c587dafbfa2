// =============================================================================
// clock_mux_formal.sv : exclusive enables of the glitch-free clock switch
// =============================================================================
module clock_mux_formal #(
    parameter bit RESET_CLK0 = 1'b0
) (
    (* gclk *) input logic gclk,
               input logic clk0,
               input logic clk1,
               input logic rst_n,
               input logic sel
);

  logic clk_out;
  logic clk1_taken;

  ppr_clock_mux #(
      .RESET_CLK0(RESET_CLK0)
  ) u_mux (
      .clk0      (clk0),
      .clk1      (clk1),
      .rst_n     (rst_n),
      .sel       (sel),
      .clk_out   (clk_out),
      .clk1_taken(clk1_taken)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge gclk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Both enables high would pass both clocks, so the output would carry
  // pulses of each and could glitch at every edge of either.
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assert (!(u_mux.enable0 && u_mux.enable1));
  end

endmodule
