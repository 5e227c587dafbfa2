// =============================================================================
// tb_sync_bit_bench.sv : level synchronizer against a delay-line model
// =============================================================================
module tb_sync_bit_bench #(
    parameter int unsigned STAGES      = 2,
    parameter logic        RESET_VALUE = 1'b0
) (
    input  logic        src_clk,
    input  logic        src_rst_n,
    input  logic        dst_clk,
    input  logic        dst_rst_n,
    input  logic        run,
    output int unsigned checks,
    output int unsigned errors
);

  logic d;
  logic q;

  ppr_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (d),
      .q    (q)
  );

  initial begin
    d      = 1'b0;
    checks = 0;
    errors = 0;
  end

  // Source level, held for a random number of source cycles
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      d <= 1'b0;
    end else if (run && $urandom_range(0, 3) == 0) begin
      d <= !d;
    end
  end

  // ---------------------------------------------------------------------------
  // Delay-line model in the destination clock
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] model;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      model = {STAGES{RESET_VALUE}};
    end else begin
      checks++;
      if (q !== model[STAGES-1]) begin
        errors++;
        $error("sync_bit: q is %b, expected %b", q, model[STAGES-1]);
      end
      model = {model[STAGES-2:0], d};
    end
  end

  always @(negedge dst_rst_n) begin
    #0.001;
    checks++;
    if (q !== RESET_VALUE) begin
      errors++;
      $error("sync_bit: q is %b in reset, expected %b", q, RESET_VALUE);
    end
  end

endmodule
