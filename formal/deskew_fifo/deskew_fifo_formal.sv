// =============================================================================
// deskew_fifo_formal.sv : order and occupancy proof of the lane FIFO
// =============================================================================
module deskew_fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter bit          ORDER = 1'b1
) (
    input logic       core_clk,
    input logic       core_rst_n,
    input logic       flush,
    input logic       wr_valid,
    input logic [1:0] pop
);

  localparam int unsigned QUEUE = 5;
  localparam int unsigned NUMBER_BITS = 4;
  localparam int unsigned WAIT_LIMIT = 4;

  typedef logic [NUMBER_BITS-1:0] number_t;

  number_t wr_data;
  number_t head;
  number_t next;
  logic    overflow;
  logic    head_valid;
  logic    next_valid;

  ppr_deskew_fifo #(
      .T    (number_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .flush     (flush),
      .wr_valid  (wr_valid),
      .wr_data   (wr_data),
      .overflow  (overflow),
      .head_valid(head_valid),
      .head      (head),
      .next_valid(next_valid),
      .next      (next),
      .pop       (pop)
  );

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge core_clk) begin
    init_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Numbered entries
  // ---------------------------------------------------------------------------
  // Each write carries its number among the kept writes. A dropped write shows
  // as overflow in the next cycle, so its number goes to the next write again.
  // A lost, repeated or reordered entry then reaches the head with a number
  // that differs from the pop count.
  number_t attempts_q;
  number_t popped_q;
  number_t written;
  number_t level;
  number_t level_before_q;
  logic    attempt;
  logic    attempt_q;
  logic    [2:0] wait_q;

  assign attempt = wr_valid && !flush;
  assign written = attempts_q - number_t'(overflow);
  assign wr_data = written;
  assign level   = written - popped_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      attempts_q     <= '0;
      popped_q       <= '0;
      attempt_q      <= 1'b0;
      level_before_q <= '0;
      wait_q         <= '0;
    end else if (flush) begin
      attempts_q     <= '0;
      popped_q       <= '0;
      attempt_q      <= 1'b0;
      level_before_q <= '0;
      wait_q         <= '0;
    end else begin
      attempts_q     <= written + number_t'(attempt);
      popped_q       <= popped_q + number_t'(pop);
      attempt_q      <= attempt;
      level_before_q <= level;
      wait_q         <= (level != '0 && !head_valid && wait_q != '1) ? wait_q + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_q) begin
      assume (!core_rst_n);
    end
    assume (pop != 2'd3);
    if (pop != '0) begin
      assume (head_valid);
    end
    if (pop == 2'd2) begin
      assume (next_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q && core_rst_n) begin
      // Occupancy
      assert (32'(level) <= DEPTH + QUEUE);
      if (head_valid) begin
        assert (level != '0);
      end
      if (next_valid) begin
        assert (32'(level) >= 2);
      end
      // A write is dropped only with DEPTH entries held
      if (overflow) begin
        assert (attempt_q && 32'(level_before_q) >= DEPTH);
      end
      // A held entry reaches the head within a few cycles
      assert (32'(wait_q) < WAIT_LIMIT);

      // Order
      if (ORDER && head_valid) begin
        assert (head == popped_q);
      end
      if (ORDER && next_valid) begin
        assert (next == popped_q + 1'b1);
      end
    end
  end

endmodule
