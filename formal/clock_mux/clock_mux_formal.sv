// =============================================================================
// clock_mux_formal.sv : glitch-free switching and reset of the clock switch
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
  // Previous step
  // ---------------------------------------------------------------------------
  // Every input counts as low before the first step, so a clock that is high
  // in the first step rises there.
  logic       clk0_q = 1'b0;
  logic       clk1_q = 1'b0;
  logic       rst_n_q = 1'b0;
  logic       sel_q = 1'b0;
  logic       clk_out_q = 1'b0;
  logic       clk1_taken_q = 1'b0;
  logic       from0_q = 1'b0;
  logic       from1_q = 1'b0;
  logic       taken_seen_q = 1'b0;
  logic       clk0_on_q = 1'b0;
  logic [1:0] leave_count_q = 2'd0;
  logic [1:0] join_count_q = 2'd0;

  logic       from0;
  logic       from1;
  logic       taken_seen;
  logic       clk0_on;
  logic [1:0] leave_count;
  logic [1:0] join_count;

  always_ff @(posedge gclk) begin
    clk0_q        <= clk0;
    clk1_q        <= clk1;
    rst_n_q       <= rst_n;
    sel_q         <= sel;
    clk_out_q     <= clk_out;
    clk1_taken_q  <= clk1_taken;
    from0_q       <= from0;
    from1_q       <= from1;
    taken_seen_q  <= taken_seen;
    clk0_on_q     <= clk0_on;
    leave_count_q <= leave_count;
    join_count_q  <= join_count;
  end

  // ---------------------------------------------------------------------------
  // Edges
  // ---------------------------------------------------------------------------
  logic clk0_rise;
  logic clk0_fall;
  logic clk1_rise;
  logic clk1_fall;
  logic out_rise;
  logic out_fall;
  logic reset_fall;

  assign clk0_rise = clk0 && !clk0_q;
  assign clk0_fall = !clk0 && clk0_q;
  assign clk1_rise = clk1 && !clk1_q;
  assign clk1_fall = !clk1 && clk1_q;
  assign out_rise = clk_out && !clk_out_q;
  assign out_fall = !clk_out && clk_out_q;
  assign reset_fall = !rst_n && rst_n_q;

  // Source of the output high phase
  // A phase that starts in a step where both clocks rise may belong to either.
  assign from0 = out_rise ? clk0_rise : from0_q;
  assign from1 = out_rise ? clk1_rise : from1_q;

  // Normal switch to clk1 since the reset
  assign taken_seen = rst_n && (taken_seen_q || clk1_taken);

  // Clock 0 side on from the reset
  // It comes on at the first low clk0 in reset and stays on while sel is low.
  assign clk0_on = RESET_CLK0 && (rst_n ? clk0_on_q && !sel : clk0_on_q || !clk0);

  // Settled select
  // Two rising edges of the clock being left end its last pulse, and two
  // rising edges of the selected clock after those start its first one.
  logic steady;
  logic leave_rise;
  logic join_rise;

  assign steady     = rst_n && rst_n_q && (sel == sel_q);
  assign leave_rise = sel ? clk0_rise : clk1_rise;
  assign join_rise  = sel ? clk1_rise : clk0_rise;

  always_comb begin
    leave_count = 2'd0;
    join_count  = 2'd0;
    if (steady) begin
      leave_count = leave_count_q + 2'(leave_rise && leave_count_q != 2'd2);
      join_count  = join_count_q + 2'(join_rise && leave_count_q == 2'd2 && join_count_q != 2'd2);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The gate latch follows its enable in every step with the pin low and keeps
  // it from the step where the pin rises, while a flop takes the value its
  // input had in the step before its edge. The latch state is therefore the
  // enable in force for the high phase of its side.
  logic held0;
  logic held1;
  logic reset_cut;

  assign held0     = u_mux.u_gate0.u_cell.held_enable;
  assign held1     = u_mux.u_gate1.u_cell.held_enable;

  // With RESET_CLK0 a reset may cut only a clk1 phase, so every clk0 phase of
  // the output is whole.
  assign reset_cut = reset_fall && (!RESET_CLK0 || from1_q);

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end

    // Exclusive sides
    assert (!(held0 && held1));

    // Output edges
    if (out_rise) begin
      assert (clk0_rise || clk1_rise);
    end
    if (out_fall) begin
      assert ((from0_q && clk0_fall) || (from1_q && clk1_fall) || reset_cut);
    end
    if (clk_out) begin
      assert ((from0 && clk0) || (from1 && clk1));
    end

    // Reset
    if (!rst_n) begin
      if (RESET_CLK0) begin
        assert (!u_mux.gated1);
      end else begin
        assert (!clk_out);
      end
    end
    if (u_mux.gated1) begin
      assert (taken_seen_q);
    end
    if (clk0_on) begin
      assert (clk_out == clk0);
    end

    // Taken flag
    if (clk1_rise && rst_n) begin
      assert (u_mux.gated1 == clk1_taken_q);
    end

    // Switch completes
    if (join_count == 2'd2) begin
      assert (clk_out == (sel ? clk1 : clk0));
    end
  end

endmodule
